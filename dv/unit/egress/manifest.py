# bll_egress unit builds, one per variant

SOURCES = ["dv/unit/egress/bll_egress.f"]

BUILDS = [
    {
        "name": "egress_srv",
        "only": "srv",
        "toplevel": "bll_egress",
        "sources": SOURCES,
        "parameters": {"DATA_W": 256, "PARTID_W": 5},
        "tests": ["test_bll_egress", "test_regulators"],
    },
    {
        "name": "egress_edge",
        "only": "edge",
        "toplevel": "bll_egress",
        "sources": SOURCES,
        "parameters": {"DATA_W": 128, "PARTID_W": 4},
        "tests": ["test_bll_egress", "test_regulators"],
    },
]
