# Top-level build, one per variant

BUILDS = [
    {
        "name": "top",
        "toplevel": "bll_top",
        "sources": ["rtl/bll_rtl.f", "rtl/bll_sva.f"],
        "variant": True,
        "ports_public": True,
        "tests": [
            "test_directed",
            "test_errors",
            "test_registers",
            "test_reset",
            "test_random",
            "test_performance",
            "test_review",
            "test_protocol_cases",
            "test_quotas",
            "test_reservations",
            "test_regulation",
            "test_tenant_setup",
            "test_monitors",
            "test_controller",
            "test_maintenance",
            "test_stash",
            "test_scrubber",
        ],
        # Rough CPU seconds of a test in srv, so the longest start first
        "seconds": {
            "default": 15,
            "test_epoch_apply_wait": 1500,
            "test_partition_control": 200,
            "test_monitor_curves": 90,
            "test_random_several_slices": 60,
            "test_random_one_slice": 50,
            "test_quota_one_slice": 50,
            "test_regulator_three_rates": 50,
        },
    },
]
