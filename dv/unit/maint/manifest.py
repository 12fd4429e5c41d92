# Maintenance engine against a tagpipe stub, small set count, one build per variant

SOURCES = ["dv/unit/maint/maint.f"]
TESTS = ["test_maint"]

BUILDS = [
    {
        "name": "maint_srv",
        "only": "srv",
        "toplevel": "bll_maint",
        "sources": SOURCES,
        "parameters": {"SET_W": 5, "PARTID_W": 5},
        "tests": TESTS,
    },
    {
        "name": "maint_edge",
        "only": "edge",
        "toplevel": "bll_maint",
        "sources": SOURCES,
        "parameters": {"SET_W": 4, "PARTID_W": 4},
        "tests": TESTS,
    },
]
