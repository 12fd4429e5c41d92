# Partition controller with the read-out model (srv only)

BUILDS = [
    {
        "name": "pctl",
        "only": "srv",
        "toplevel": "bll_pctl_harness",
        "sources": ["dv/unit/pctl/pctl.f"],
        "parameters": {"NUM_SLICES": 8, "PARTID_W": 5},
        "tests": ["test_pctl_directed", "test_pctl_mixes", "test_pctl_model", "test_pctl_races"],
    },
]
