/* Banihal-LLC register map, APB4 byte addresses (hand-written) */
#ifndef BLL_REGS_H
#define BLL_REGS_H

/* Global registers */
#define BLL_ID                    0x00000u
#define BLL_ID_VALUE              0x424C4C01u
#define BLL_CONFIG                0x00004u
#define BLL_CONFIG_SLICES_LSB     0
#define BLL_CONFIG_PARTIDS_LSB    8
#define BLL_CONFIG_SET_BITS_LSB   16
#define BLL_CONFIG_WORDS_LSB      24
#define BLL_CONFIG_PCTL_BIT       28
#define BLL_CONFIG_SRV_VALUE      0x140B2008u
#define BLL_CONFIG_EDGE_VALUE     0x020A1004u
#define BLL_STATUS                0x00008u
#define BLL_STATUS_INIT_DONE      (1u << 0)
#define BLL_STATUS_COMMIT_PENDING (1u << 1)
#define BLL_STATUS_MAINT_BUSY     (1u << 2)

/* Epochs and commit */
#define BLL_EPOCH_LEN             0x00010u
#define BLL_EPOCH_LEN_RESET       0x00100000u
#define BLL_EPOCH_COUNT           0x00014u
#define BLL_COMMIT                0x00018u
#define BLL_COMMIT_GO             (1u << 0)
#define BLL_COMMIT_PENDING        (1u << 0)
#define BLL_COMMIT_REJECTED       (1u << 1)
#define BLL_COMMIT_APPLIED        (1u << 2)
#define BLL_COMMIT_ERR_RES_SUM    (1u << 4)
#define BLL_COMMIT_ERR_RES_CAP    (1u << 5)
#define BLL_COMMIT_ERR_CAP_RANGE  (1u << 6)
#define BLL_COMMIT_ERR_GUAR_CEIL  (1u << 7)
#define BLL_COMMIT_ERR_GUAR_SUM   (1u << 8)
#define BLL_COMMIT_ERR_CEIL_RANGE (1u << 9)
#define BLL_COMMIT_ERR_OUTSTANDING (1u << 10)
#define BLL_COMMIT_ERR_BW_RANGE   (1u << 11)
#define BLL_COMMIT_ERR_PARTID_MASK (0x1Fu << 16)
#define BLL_COMMIT_ERR_PARTID_LSB 16

/* Maintenance */
#define BLL_MAINT_CMD             0x00020u
#define BLL_MAINT_OP_LSB          0
#define BLL_MAINT_OP_CLEAN        1u
#define BLL_MAINT_OP_INVAL        2u
#define BLL_MAINT_OP_CLEAN_INVAL  3u
#define BLL_MAINT_SCOPE_LSB       2
#define BLL_MAINT_SCOPE_ALL       0u
#define BLL_MAINT_SCOPE_RANGE     1u
#define BLL_MAINT_SCOPE_PARTID    2u
#define BLL_MAINT_SCOPE_WAY       3u
#define BLL_MAINT_PARTID_LSB      8
#define BLL_MAINT_WAY_LSB         16
#define BLL_MAINT_GO              (1u << 31)
#define BLL_MAINT_ADDR_LO         0x00024u
#define BLL_MAINT_ADDR_HI         0x00028u
#define BLL_MAINT_END_LO          0x0002Cu
#define BLL_MAINT_END_HI          0x00030u
#define BLL_MAINT_STATUS          0x00034u
#define BLL_MAINT_STATUS_BUSY     (1u << 0)
#define BLL_MAINT_STATUS_DONE     (1u << 1)
#define BLL_MAINT_STATUS_RECLAIM  (1u << 2)

/* Interrupts */
#define BLL_IRQ_STATUS            0x00040u
#define BLL_IRQ_ENABLE            0x00044u
#define BLL_IRQ_ERRLOG            (1u << 0)
#define BLL_IRQ_MAINT_DONE        (1u << 1)
#define BLL_IRQ_COMMIT_REJ        (1u << 2)
#define BLL_IRQ_PCTL_DONE         (1u << 3)
#define BLL_IRQ_PARTID_ERR        (1u << 4)
#define BLL_IRQ_LOG_OVF           (1u << 5)

/* Error log */
#define BLL_ERRLOG_STATUS         0x00050u
#define BLL_ERRLOG_COUNT_MASK     0x1Fu
#define BLL_ERRLOG_OVERFLOW       (1u << 8)
#define BLL_ERRLOG_INFO           0x00054u
#define BLL_ERRLOG_TYPE_LSB       0
#define BLL_ERRLOG_SLICE_LSB      4
#define BLL_ERRLOG_PARTID_LSB     8
#define BLL_ERRLOG_WAY_LSB        16
#define BLL_ERRLOG_SYNDROME_LSB   24
#define BLL_ERRLOG_ADDR_LO        0x00058u
#define BLL_ERRLOG_ADDR_HI        0x0005Cu
#define BLL_ERRLOG_POP            0x00060u
#define BLL_ERRLOG_POP_HEAD       (1u << 0)
#define BLL_ERRLOG_CLEAR_OVF      (1u << 1)
#define BLL_PARTID_ERR_COUNT      0x00064u
#define BLL_SCRUB_INTERVAL        0x00070u

/* Error types */
#define BLL_ERR_TAG_CORR          1u
#define BLL_ERR_TAG_FATAL         2u
#define BLL_ERR_DATA_CORR         3u
#define BLL_ERR_DATA_CLEAN        4u
#define BLL_ERR_DATA_DIRTY        5u
#define BLL_ERR_VICTIM            6u
#define BLL_ERR_MEM_READ          7u
#define BLL_ERR_MEM_WRITE         8u
#define BLL_ERR_MEM_POISON        9u

/* Utility monitor bindings, shadow and active */
#define BLL_UMON_BIND_BASE        0x00100u
#define BLL_UMON_BIND_ACTIVE_BASE 0x00180u
#define BLL_UMON_STRIDE           0x4u
#define BLL_UMON_COUNT            8
#define BLL_UMON_BIND_PARTID_LSB  0
#define BLL_UMON_BIND_ENABLE      (1u << 31)

/* Partition controller (srv) */
#define BLL_PCTL_CTRL             0x00200u
#define BLL_PCTL_CTRL_ENABLE      (1u << 0)
#define BLL_PCTL_CTRL_EPOCHS_LSB  8
#define BLL_PCTL_MARGIN           0x00204u
#define BLL_PCTL_BASE_CPI         0x00208u
#define BLL_PCTL_MISS_PENALTY     0x0020Cu
#define BLL_PCTL_STATUS           0x00210u
#define BLL_PCTL_FAIR_SPEEDUP     0x00214u
#define BLL_PCTL_QOS              0x00218u
#define BLL_PCTL_SCHEDULE         0x0021Cu
#define BLL_PCTL_CYCLES           0x00220u
#define BLL_PCTL_CTRL_EPOCHS_RESET 16u
#define BLL_PCTL_MARGIN_RESET     0x0CCDu
#define BLL_PCTL_BASE_CPI_RESET   0x0100u
#define BLL_PCTL_MISS_PENALTY_RESET 200u
#define BLL_PCTL_STATUS_BUSY      (1u << 0)
#define BLL_PCTL_STATUS_VALID     (1u << 1)
#define BLL_PCTL_STATUS_TENANTS_LSB 8
#define BLL_PCTL_STATUS_DECISIONS_LSB 16
#define BLL_PCTL_SCHED_M_LSB      0
#define BLL_PCTL_SCHED_N_LSB      4
#define BLL_PCTL_SCHED_POSITION_LSB 8
#define BLL_PCTL_SCHED_EXPANDED_LSB 16
#define BLL_PCTL_SCHED_THRASHING_LSB 24
#define BLL_PCTL_STATUS_SHORT     (1u << 2)
#define BLL_PCTL_STATUS_ABORTED   (1u << 3)
#define BLL_PCTL_STATUS_REJECTED  (1u << 4)
#define BLL_PCTL_QOS_LIMIT        0x00224u
#define BLL_PCTL_QOS_LIMIT_RESET  0x0CCCu
#define BLL_PCTL_TENANT_BASE      0x00240u
#define BLL_PCTL_ALLOC_BASE       0x00300u
#define BLL_PCTL_ALLOC_STRIDE     0x20u

/* Retired instructions per PARTID in the last epoch */
#define BLL_INST_COUNT_BASE       0x00400u
#define BLL_INST_COUNT_STRIDE     0x4u

/* PART_CFG, shadow (read-write) and active (read-only) */
#define BLL_PART_CFG_BASE         0x01000u
#define BLL_PART_ACTIVE_BASE      0x02000u
#define BLL_PART_STRIDE           0x20u
#define BLL_PART_GUARANTEE        0x00u
#define BLL_PART_CEILING          0x04u
#define BLL_PART_MSHR             0x08u
#define BLL_PART_MSHR_RESERVE_LSB 0
#define BLL_PART_MSHR_CAP_LSB     8
#define BLL_PART_FILL_BW          0x0Cu
#define BLL_PART_WB_BW            0x10u
#define BLL_PART_BW_RATE_LSB      0
#define BLL_PART_BW_BURST_LSB     16
#define BLL_PART_BW_UNLIMITED     (1u << 31)
#define BLL_PART_STASH_QUOTA      0x14u
#define BLL_PART_WEIGHT           0x18u
#define BLL_PART_OUTSTANDING      0x1Cu
#define BLL_PART_OUT_READ_LSB     0
#define BLL_PART_OUT_WRITE_LSB    16
#define BLL_PART_OUTSTANDING_RESET 0x00200080u
#define BLL_PART_MSHR_RESET       0x00004000u
#define BLL_PART_BW_RESET         0x80100000u
#define BLL_PART_WEIGHT_RESET     0x00000001u
#define BLL_SRV_TOTAL_LINES       0x00040000u
#define BLL_EDGE_TOTAL_LINES      0x00010000u

/* Per-slice windows: counters per PARTID, slice status, monitor snapshots */
#define BLL_SLICE_BASE            0x10000u
#define BLL_SLICE_STRIDE          0x1000u
#define BLL_SLICE_CNT_PART_STRIDE 0x40u
#define BLL_SLICE_CNT_STRIDE      0x4u
#define BLL_CNT_OCCUPANCY         0u
#define BLL_CNT_READ_HIT          1u
#define BLL_CNT_READ_MISS         2u
#define BLL_CNT_WRITE_HIT         3u
#define BLL_CNT_WRITE_MISS        4u
#define BLL_CNT_FILL              5u
#define BLL_CNT_BYPASS            6u
#define BLL_CNT_WRITEBACK         7u
#define BLL_CNT_NACK              8u
#define BLL_CNT_EVICTED           9u
#define BLL_CNT_STASH_HIT         10u
#define BLL_CNT_STASH_UNREAD      11u
#define BLL_CNT_STASH_FALLBACK    12u
#define BLL_CNT_VIEW              13u
#define BLL_CNT_UNREGULATED       14u
#define BLL_CNT_STASH_OCC         15u
#define BLL_SLICE_STATUS          0x800u
#define BLL_SLICE_STATUS_INIT_DONE (1u << 0)
#define BLL_SLICE_STATUS_IDLE     (1u << 1)
#define BLL_SLICE_STATUS_RECLAIM  (1u << 2)
#define BLL_SLICE_UMON_BASE       0xC00u
#define BLL_SLICE_UMON_STRIDE     0x80u
#define BLL_UMON_SNAP_HIT_STRIDE  0x4u
#define BLL_UMON_SNAP_MISS        0x40u
#define BLL_UMON_SNAP_DROPPED     0x44u

#endif
