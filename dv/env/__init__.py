"""Top-level testbench of Banihal-LLC."""
