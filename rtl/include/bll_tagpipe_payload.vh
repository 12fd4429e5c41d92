// Tagpipe request fields carried from T0 to T4, as offsets into the payload
`ifndef BLL_TAGPIPE_PAYLOAD_VH
`define BLL_TAGPIPE_PAYLOAD_VH

`define BLL_TP_WAY       0
`define BLL_TP_OP        (`BLL_TP_WAY + `BLL_WAY_W)
`define BLL_TP_BAD       (`BLL_TP_OP + `BLL_IOP_W)
`define BLL_TP_ERR       (`BLL_TP_BAD + 1)
`define BLL_TP_FULL      (`BLL_TP_ERR + 1)
`define BLL_TP_DIRTY     (`BLL_TP_FULL + 1)
`define BLL_TP_WBB       (`BLL_TP_DIRTY + 1)
`define BLL_TP_LB        (`BLL_TP_WBB + `BLL_WBB_IDX_W)
`define BLL_TP_PARTIAL   (`BLL_TP_LB + `BLL_LB_IDX_W)
`define BLL_TP_FULL_LINE (`BLL_TP_PARTIAL + 1)
`define BLL_TP_WDATA     (`BLL_TP_FULL_LINE + 1)
`define BLL_TP_MASK      (`BLL_TP_WDATA + `BLL_LINE_BITS)
`define BLL_TP_HANDLE    (`BLL_TP_MASK + `BLL_LINE_BYTES)
`define BLL_TP_SEQ       (`BLL_TP_HANDLE + `BLL_HANDLE_W)
`define BLL_TP_SLOT      (`BLL_TP_SEQ + `BLL_SEQ_W)
`define BLL_TP_WRITE     (`BLL_TP_SLOT + `BLL_IDSLOT_W)
`define BLL_TP_PARTID    (`BLL_TP_WRITE + 1)

// The rest follow the owner field, so they use the PARTID_W and ROWS_W
// parameters of the module that includes this file
`define BLL_TP_LINE      (`BLL_TP_PARTID + PARTID_W)
`define BLL_TP_SRC       (`BLL_TP_LINE + `BLL_LINE_W)
`define BLL_TP_STASH     (`BLL_TP_SRC + 3)
`define BLL_TP_ROWS      (`BLL_TP_STASH + 1)
`define BLL_TP_PAYLOAD_W (`BLL_TP_ROWS + ROWS_W)

// Source codes in the payload
`define BLL_TP_SRC_RMW   0
`define BLL_TP_SRC_FILL  1
`define BLL_TP_SRC_DT    2
`define BLL_TP_SRC_MT    3
`define BLL_TP_SRC_IG    4
`define BLL_TP_SRC_SC    5
`define BLL_TP_SOURCES   6

`endif
