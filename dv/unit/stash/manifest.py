# bll_stash unit builds, one per PARTID width

BUILDS = [
    {
        "name": "stash_srv",
        "only": "srv",
        "toplevel": "bll_stash",
        "sources": ["dv/unit/stash/stash.f"],
        "parameters": {"PARTID_W": 5},
        "tests": ["test_bll_stash"],
    },
    {
        "name": "stash_edge",
        "only": "edge",
        "toplevel": "bll_stash",
        "sources": ["dv/unit/stash/stash.f"],
        "parameters": {"PARTID_W": 4},
        "tests": ["test_bll_stash"],
    },
]
