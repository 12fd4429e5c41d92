# Ingress unit builds: the whole unit per variant, and its read and write sides alone

BUILDS = [
    {
        "name": "ingress_srv",
        "only": "srv",
        "toplevel": "bll_ingress",
        "sources": ["dv/unit/ingress/ingress.f"],
        "parameters": {"DATA_W": 256, "PARTID_W": 5},
        "tests": ["test_ingress", "test_rob"],
    },
    {
        "name": "ingress_edge",
        "only": "edge",
        "toplevel": "bll_ingress",
        "sources": ["dv/unit/ingress/ingress.f"],
        "parameters": {"DATA_W": 128, "PARTID_W": 4},
        "tests": ["test_ingress", "test_rob"],
    },
    {
        "name": "ingress_read_srv",
        "only": "srv",
        "toplevel": "bll_ingress_read",
        "sources": ["dv/unit/ingress/ingress.f"],
        "parameters": {"DATA_W": 256, "PARTID_W": 5},
        "tests": ["test_ingress_read_side"],
    },
    {
        "name": "ingress_read_edge",
        "only": "edge",
        "toplevel": "bll_ingress_read",
        "sources": ["dv/unit/ingress/ingress.f"],
        "parameters": {"DATA_W": 128, "PARTID_W": 4},
        "tests": ["test_ingress_read_side"],
    },
    {
        "name": "ingress_write_srv",
        "only": "srv",
        "toplevel": "bll_ingress_write",
        "sources": ["dv/unit/ingress/ingress.f"],
        "parameters": {"DATA_W": 256, "PARTID_W": 5},
        "tests": ["test_ingress_write_side"],
    },
    {
        "name": "ingress_write_edge",
        "only": "edge",
        "toplevel": "bll_ingress_write",
        "sources": ["dv/unit/ingress/ingress.f"],
        "parameters": {"DATA_W": 128, "PARTID_W": 4},
        "tests": ["test_ingress_write_side"],
    },
]
