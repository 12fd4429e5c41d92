# bll_data unit builds, one per variant

SOURCES = ["dv/unit/data/bll_data.f"]

BUILDS = [
    {
        "name": "data_srv",
        "only": "srv",
        "toplevel": "bll_data",
        "sources": SOURCES,
        "parameters": {"SET_W": 11, "DATA_W": 256, "PARTID_W": 5},
        "tests": ["test_bll_data"],
    },
    {
        "name": "data_edge",
        "only": "edge",
        "toplevel": "bll_data",
        "sources": SOURCES,
        "parameters": {"SET_W": 10, "DATA_W": 128, "PARTID_W": 4},
        "tests": ["test_bll_data"],
    },
]
