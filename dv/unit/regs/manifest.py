# Register block with its configuration stops, one build per variant

SOURCES = ["dv/unit/regs/regs.f"]
TESTS = ["test_regs"]

BUILDS = [
    {
        "name": "regs_srv",
        "only": "srv",
        "toplevel": "bll_regs_harness",
        "sources": SOURCES,
        "parameters": {"NUM_SLICES": 8, "SET_W": 11, "DATA_W": 256, "PARTID_W": 5, "HAS_PCTL": 1},
        "tests": TESTS + ["test_regs_update"],
    },
    {
        "name": "regs_edge",
        "only": "edge",
        "toplevel": "bll_regs_harness",
        "sources": SOURCES,
        "parameters": {"NUM_SLICES": 4, "SET_W": 10, "DATA_W": 128, "PARTID_W": 4, "HAS_PCTL": 0},
        "tests": TESTS,
    },
]
