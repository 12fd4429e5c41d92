# bll_umon unit builds, one per variant geometry

BUILDS = [
    {
        "name": "umon_srv",
        "only": "srv",
        "toplevel": "bll_umon",
        "sources": ["dv/unit/umon/umon.f"],
        "parameters": {"SET_W": 11, "PARTID_W": 5},
        "tests": ["test_bll_umon"],
    },
    {
        "name": "umon_edge",
        "only": "edge",
        "toplevel": "bll_umon",
        "sources": ["dv/unit/umon/umon.f"],
        "parameters": {"SET_W": 10, "PARTID_W": 4},
        "tests": ["test_bll_umon"],
    },
]
