// ============================================================================
// jx_defs.vh : shared parameters, widths and field layouts
// ============================================================================

`ifndef JX_DEFS_VH
`define JX_DEFS_VH

// ----------------------------------------------------------------------------
// Port count
// ----------------------------------------------------------------------------
// The reduced build sets JX_NUM_PORTS to 4 in its file list.
`ifndef JX_NUM_PORTS
`define JX_NUM_PORTS 16
`endif

`define JX_PORT_W          $clog2(`JX_NUM_PORTS)
`define JX_FCN_W           ($clog2(`JX_NUM_PORTS) + 1)
`define JX_NUM_CLASSES     2
`define JX_NUM_QUEUES      (2 * `JX_NUM_PORTS)
// Queue index {class, fcn - 1}
`define JX_QUEUE_W         ($clog2(`JX_NUM_PORTS) + 1)

// Class encoding
`define JX_CLASS_HIGH      1'b0
`define JX_CLASS_LOW       1'b1

// ----------------------------------------------------------------------------
// Slot and scheduling cycle
// ----------------------------------------------------------------------------
`define JX_SLOT_CYCLES     12
`define JX_SC_CYCLES       6
`define JX_PHASE_W         3
// Phase value of the extra cycles of a stretched scheduling cycle
`define JX_PHASE_IDLE      3'd6
`define JX_SC_COUNT_W      16

// ----------------------------------------------------------------------------
// Cells, words and stores
// ----------------------------------------------------------------------------
`define JX_CELL_BYTES      256
`define JX_HDR_BYTES       16
`define JX_AXI_W           256
`define JX_BEATS           8
`define JX_DATA_W          512
`define JX_CHECK_W         64
`define JX_WORD_W          576
`define JX_WORDS           4
`define JX_WORD_IDX_W      2
`define JX_LANE_W          64
`define JX_LANE_CODE_W     72
`define JX_LANES           8

`define JX_CELLS           128
`define JX_CELL_W          7
`define JX_CELL_CNT_W      8
`define JX_MB_AVAIL_MAX    126

// ----------------------------------------------------------------------------
// Sequence numbers and groups
// ----------------------------------------------------------------------------
`define JX_SEQ_W           12
`define JX_GROUPS          4096
`define JX_GROUP_W         12
`define JX_CONG_CAP        128
`define JX_CONG_BUDGET     96
`define JX_CONG_CNT_W      12

// ----------------------------------------------------------------------------
// Cell header fields (beat 0, byte 0 in tdata[7:0])
// ----------------------------------------------------------------------------
`define JX_HDR_VERSION     4'h1
`define JX_HDR_VER_LSB     4
`define JX_HDR_VER_MSB     7
`define JX_HDR_MCAST_BIT   3
`define JX_HDR_PRIO_LSB    0
`define JX_HDR_PRIO_MSB    2
`define JX_HDR_DEST_LSB    8
`define JX_HDR_DEST_MSB    19
`define JX_HDR_RSVD0_LSB   20
`define JX_HDR_RSVD0_MSB   23
`define JX_HDR_RSVD1_LSB   112
`define JX_HDR_RSVD1_MSB   119
`define JX_HDR_CRC_LSB     120
`define JX_HDR_CRC_MSB     127

// ----------------------------------------------------------------------------
// Drop reasons at ingress
// ----------------------------------------------------------------------------
`define JX_DROP_W          3
`define JX_DROP_HEADER     3'd0
`define JX_DROP_LENGTH     3'd1
`define JX_DROP_TUSER      3'd2
`define JX_DROP_NO_SLOT    3'd3
`define JX_DROP_ADMIT      3'd4
`define JX_DROP_EMPTY      3'd5
`define JX_DROP_GROUP_ECC  3'd6
`define JX_DROP_DISABLED   3'd7

// ----------------------------------------------------------------------------
// SEC-DED code
// ----------------------------------------------------------------------------
// Check bits of the extended Hamming code over data_w bits
`define JX_SECDED_CHECK_W(data_w) \
    (((data_w) <= 4) ? 4 : ((data_w) <= 11) ? 5 : ((data_w) <= 26) ? 6 : \
     ((data_w) <= 57) ? 7 : ((data_w) <= 120) ? 8 : 9)

// ----------------------------------------------------------------------------
// ECC injection
// ----------------------------------------------------------------------------
`define JX_INJ_ARRAY_W     3
`define JX_INJ_DATA        0
`define JX_INJ_DESC        1
`define JX_INJ_LINK        2
`define JX_INJ_FREE        3
`define JX_INJ_COPY        4
`define JX_INJ_IB_ARRAYS   5
`define JX_INJ_MB_ARRAYS   5
// The output buffer has arrays 0, 2 and 3, and arm 1 is left unused
`define JX_INJ_OB_ARRAYS   4
// Arms that jx_ctrl drives to an output buffer, for arrays 0, 2 and 3
`define JX_INJ_OB_ARMS     3
`define JX_INJ_PATTERN_W   8

// ----------------------------------------------------------------------------
// ECC event flags
// ----------------------------------------------------------------------------
// One flag per check that can find an error in a cycle
`define JX_IB_CORR_CHECKS   5
`define JX_IB_UNCORR_CHECKS 2
`define JX_IB_FATAL_CHECKS  3
`define JX_MB_CORR_CHECKS   2
`define JX_MB_UNCORR_CHECKS 2
`define JX_GT_CORR_CHECKS   3
`define JX_GT_UNCORR_CHECKS 3

`endif
