# Ring stops of every slice in one harness, one build per variant

SOURCES = ["dv/unit/occring/occring.f"]
TESTS = ["test_occring", "test_ring_review"]

BUILDS = [
    {
        "name": "occring_srv",
        "only": "srv",
        "toplevel": "bll_occring_harness",
        "sources": SOURCES,
        "parameters": {"NUM_SLICES": 8, "PARTID_W": 5},
        "tests": TESTS,
    },
    {
        "name": "occring_edge",
        "only": "edge",
        "toplevel": "bll_occring_harness",
        "sources": SOURCES,
        "parameters": {"NUM_SLICES": 4, "PARTID_W": 4},
        "tests": TESTS,
    },
]
