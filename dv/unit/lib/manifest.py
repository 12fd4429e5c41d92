# Library unit builds

BUILDS = [
    {
        "name": "ram_sp",
        "toplevel": "bll_ram_sp",
        "sources": ["rtl/lib/bll_ram_sp.v", "rtl/lib/bll_ram_sp_sva.sv"],
        "parameters": {"DEPTH": 48, "WIDTH": 40},
        "tests": ["test_bll_ram_sp"],
    },
    {
        "name": "ram_1r1w",
        "toplevel": "bll_ram_1r1w",
        "sources": ["rtl/lib/bll_ram_1r1w.v", "rtl/lib/bll_ram_1r1w_sva.sv"],
        "parameters": {"DEPTH": 48, "WIDTH": 20},
        "tests": ["test_bll_ram_1r1w"],
    },
    {
        "name": "fifo_depth5",
        "toplevel": "bll_fifo",
        "sources": ["rtl/lib/bll_fifo.v", "rtl/lib/bll_fifo_sva.sv"],
        "parameters": {"DEPTH": 5, "WIDTH": 16},
        "tests": ["test_bll_fifo"],
    },
    {
        "name": "fifo_depth4",
        "toplevel": "bll_fifo",
        "sources": ["rtl/lib/bll_fifo.v", "rtl/lib/bll_fifo_sva.sv"],
        "parameters": {"DEPTH": 4, "WIDTH": 16},
        "tests": ["test_bll_fifo"],
    },
    {
        "name": "skid",
        "toplevel": "bll_skid",
        "sources": ["rtl/lib/bll_skid.v", "rtl/lib/bll_skid_sva.sv"],
        "parameters": {"WIDTH": 16},
        "tests": ["test_bll_skid"],
    },
    {
        "name": "rr_arb",
        "toplevel": "bll_rr_arb",
        "sources": ["rtl/lib/bll_rr_arb.v", "rtl/lib/bll_rr_arb_sva.sv"],
        "parameters": {"N": 5},
        "tests": ["test_bll_rr_arb"],
    },
    {
        "name": "secded_31",
        "toplevel": "tb_secded",
        "sources": [
            "rtl/lib/bll_secded_enc.v",
            "rtl/lib/bll_secded_dec.v",
            "rtl/lib/bll_secded_enc_sva.sv",
            "rtl/lib/bll_secded_dec_sva.sv",
            "dv/unit/lib/tb_secded.sv",
        ],
        "parameters": {"DATA_W": 31},
        "tests": ["test_bll_secded_enc", "test_bll_secded_dec"],
    },
    {
        "name": "secded_64",
        "toplevel": "tb_secded",
        "sources": [
            "rtl/lib/bll_secded_enc.v",
            "rtl/lib/bll_secded_dec.v",
            "rtl/lib/bll_secded_enc_sva.sv",
            "rtl/lib/bll_secded_dec_sva.sv",
            "dv/unit/lib/tb_secded.sv",
        ],
        "parameters": {"DATA_W": 64},
        "tests": ["test_bll_secded_enc", "test_bll_secded_dec"],
    },
]
