# MSHR unit builds, one per variant

SOURCES = ["dv/unit/mshr/mshr.f"]
TESTS = ["test_bll_mshr", "test_records", "test_service", "test_wait", "test_stage", "test_wait_line"]

BUILDS = [
    {
        "name": "mshr_srv",
        "only": "srv",
        "toplevel": "bll_mshr",
        "sources": SOURCES,
        "parameters": {"DATA_W": 256, "PARTID_W": 5, "NUM_WREC": 96},
        "tests": TESTS,
    },
    {
        "name": "mshr_edge",
        "only": "edge",
        "toplevel": "bll_mshr",
        "sources": SOURCES,
        "parameters": {"DATA_W": 128, "PARTID_W": 4, "NUM_WREC": 64},
        "tests": TESTS,
    },
]
