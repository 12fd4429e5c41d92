# bll_tagpipe unit builds, one per variant geometry

TESTS = ["test_bll_tagpipe", "test_same_set", "test_order", "test_maint_stash", "test_row_forward",
         "test_late_refusals"]

BUILDS = [
    {
        "name": "tagpipe_srv",
        "only": "srv",
        "toplevel": "bll_tagpipe",
        "sources": ["dv/unit/tagpipe/tagpipe.f"],
        "parameters": {"SET_W": 11, "PARTID_W": 5, "ROWS_W": 2},
        "tests": TESTS,
    },
    {
        "name": "tagpipe_edge",
        "only": "edge",
        "toplevel": "bll_tagpipe",
        "sources": ["dv/unit/tagpipe/tagpipe.f"],
        "parameters": {"SET_W": 10, "PARTID_W": 4, "ROWS_W": 4},
        "tests": TESTS,
    },
]
