"""Transaction-level reference model of Banihal-LLC."""
