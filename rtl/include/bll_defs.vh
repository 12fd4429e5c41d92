// Banihal-LLC shared parameters, field widths and encodings
`ifndef BLL_DEFS_VH
`define BLL_DEFS_VH

// Geometry common to both variants
`define BLL_ADDR_W          40
`define BLL_LINE_BYTES      64
`define BLL_OFFSET_W        6
`define BLL_LINE_W          34
`define BLL_LINE_BITS       512
`define BLL_WORDS           8
`define BLL_WAYS            16
`define BLL_WAY_W           4
`define BLL_BANKS           4
`define BLL_BANK_W          2
`define BLL_RRPV_W          2

// Variant sets (the Makefile passes one set to bll_top as parameters)
`define BLL_SRV_NUM_SLICES  8
`define BLL_SRV_SET_W       11
`define BLL_SRV_DATA_W      256
`define BLL_SRV_PARTID_W    5
`define BLL_SRV_HAS_PCTL    1
`define BLL_SRV_NUM_WREC    96

`define BLL_EDGE_NUM_SLICES 4
`define BLL_EDGE_SET_W      10
`define BLL_EDGE_DATA_W     128
`define BLL_EDGE_PARTID_W   4
`define BLL_EDGE_HAS_PCTL   0
`define BLL_EDGE_NUM_WREC   64

// Port widths
`define BLL_AXI_ID_W        8
`define BLL_AXI_USER_W      8
`define BLL_MEM_ID_W        6
`define BLL_APB_ADDR_W      20
`define BLL_INST_COUNT_W    16
`define BLL_USER_PARTID_W   5

// AxUSER fields
`define BLL_USER_PARTID_LSB 0
`define BLL_USER_STASH_BIT  5

// Slice resources
`define BLL_NUM_MSHR        64
`define BLL_MSHR_IDX_W      6
`define BLL_NUM_LB          72
`define BLL_LB_IDX_W        7
`define BLL_NUM_FQ          8
`define BLL_FQ_IDX_W        3
`define BLL_NUM_TARGETS     8
`define BLL_NUM_WAIT        8
`define BLL_WAIT_IDX_W      3
`define BLL_TARGET_IDX_W    3
`define BLL_NUM_WBB         32
`define BLL_WBB_IDX_W       5
`define BLL_WREC_IDX_W      7
`define BLL_NUM_WBUF        32
`define BLL_WBUF_IDX_W      5
`define BLL_NUM_ROB         128
`define BLL_ROB_IDX_W       7
`define BLL_NUM_IDSLOT      32
`define BLL_IDSLOT_W        5
`define BLL_SEQ_W           8
`define BLL_HANDLE_W        7
`define BLL_TAG_WQ_DEPTH    4
`define BLL_NUM_LOCKS       8
`define BLL_DATA_Q_DEPTH    8
`define BLL_ERRLOG_DEPTH    16
`define BLL_RING_SLACK      8

// Monitor read-out answer latency and the controller's tenant limit
`define BLL_UMON_RD_LAT     2
`define BLL_NUM_MONITORS    8

// Tag entry {valid, dirty, stashed, owner, tag} is 31 bits in both variants
`define BLL_TAG_ENTRY_W     31
`define BLL_TAG_ECC_W       7
`define BLL_TAG_CODE_W      38
`define BLL_WORD_ECC_W      8
`define BLL_WORD_CODE_W     72

// Request opcodes, ingress to tagpipe
`define BLL_REQ_READ        1'b0
`define BLL_REQ_WRITE       1'b1

// T4 response codes, tagpipe to ingress
`define BLL_RSP_W           3
`define BLL_RSP_ACCEPT      3'd0
`define BLL_RSP_ACCEPT_LATE 3'd1
`define BLL_RSP_NACK_MSHR   3'd2
`define BLL_RSP_NACK_TGT    3'd3
`define BLL_RSP_NACK_WBB    3'd4
`define BLL_RSP_NACK_LINE   3'd5
`define BLL_RSP_NACK_ORDER  3'd6
`define BLL_RSP_RETRY       3'd7

// Internal tagpipe operations (ECC and maintenance source)
`define BLL_IOP_W           3
`define BLL_IOP_ECC_INVAL   3'd0
`define BLL_IOP_SCRUB       3'd1
`define BLL_IOP_CLEAN       3'd2
`define BLL_IOP_INVAL       3'd3
`define BLL_IOP_CLEAN_INVAL 3'd4
`define BLL_IOP_RECLAIM     3'd5

// Data unit operations, tagpipe T4 to bll_data
`define BLL_DOP_W           3
`define BLL_DOP_READ        3'd0
`define BLL_DOP_WRITE       3'd1
`define BLL_DOP_FILL        3'd2
`define BLL_DOP_EVICT       3'd3
`define BLL_DOP_SCRUB       3'd4

// MSHR operations, tagpipe T4 to bll_mshr
`define BLL_MOP_W           3
`define BLL_MOP_ALLOC_READ  3'd0
`define BLL_MOP_ALLOC_LINE  3'd1
`define BLL_MOP_ADD_READ    3'd2
`define BLL_MOP_MERGE_WRITE 3'd3
`define BLL_MOP_WRITE_THRU  3'd4
`define BLL_MOP_FILL_DONE   3'd5
`define BLL_MOP_EVICT       3'd6
`define BLL_MOP_ALLOC_WAIT  3'd7

// Error log entry types
`define BLL_ERR_W           4
`define BLL_ERR_TAG_CORR    4'd1
`define BLL_ERR_TAG_FATAL   4'd2
`define BLL_ERR_DATA_CORR   4'd3
`define BLL_ERR_DATA_CLEAN  4'd4
`define BLL_ERR_DATA_DIRTY  4'd5
`define BLL_ERR_VICTIM      4'd6
`define BLL_ERR_MEM_READ    4'd7
`define BLL_ERR_MEM_WRITE   4'd8
`define BLL_ERR_MEM_POISON  4'd9

// Per-slice per-PARTID event counters
`define BLL_CNT_W           4
`define BLL_CNT_OCCUPANCY   4'd0
`define BLL_CNT_READ_HIT    4'd1
`define BLL_CNT_READ_MISS   4'd2
`define BLL_CNT_WRITE_HIT   4'd3
`define BLL_CNT_WRITE_MISS  4'd4
`define BLL_CNT_FILL        4'd5
`define BLL_CNT_BYPASS      4'd6
`define BLL_CNT_WRITEBACK   4'd7
`define BLL_CNT_NACK        4'd8
`define BLL_CNT_EVICTED     4'd9
`define BLL_CNT_STASH_HIT   4'd10
`define BLL_CNT_STASH_UNREAD 4'd11
`define BLL_CNT_STASH_FALLBACK 4'd12
`define BLL_CNT_VIEW        4'd13
`define BLL_CNT_UNREGULATED 4'd14
`define BLL_CNT_STASH_OCC   4'd15
`define BLL_NUM_CNT         16

// IRQ_STATUS bits
`define BLL_IRQ_ERRLOG      0
`define BLL_IRQ_MAINT_DONE  1
`define BLL_IRQ_COMMIT_REJ  2
`define BLL_IRQ_PCTL_DONE   3
`define BLL_IRQ_PARTID_ERR  4
`define BLL_IRQ_LOG_OVF     5
`define BLL_IRQ_W           6

// PART_CFG row of one PARTID on the shadow broadcast, field offsets
`define BLL_ROW_GUARANTEE   0
`define BLL_ROW_CEILING     19
`define BLL_ROW_RESERVE     38
`define BLL_ROW_CAP         45
`define BLL_ROW_FILL_BW     52
`define BLL_ROW_WB_BW       84
`define BLL_ROW_STASH       116
`define BLL_ROW_WEIGHT      132
`define BLL_ROW_READ_CAP    140
`define BLL_ROW_WRITE_CAP   148
`define BLL_ROW_W           154

// Reset values of the active PART_CFG
`define BLL_RST_MSHR_CAP    7'd64
`define BLL_RST_MSHR_RES    7'd0
`define BLL_RST_BURST       8'd16
`define BLL_RST_WEIGHT      8'd1

`endif
