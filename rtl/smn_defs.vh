`ifndef SMN_DEFS_VH
`define SMN_DEFS_VH

// bus widths
`define SMN_AXI_AW          40
`define SMN_AXI_DW          256
`define SMN_AXI_SW          32
`define SMN_AXI_IDW         3
`define SMN_AXIL_AW         12
`define SMN_AXIL_DW         32
`define SMN_SPAD_AW         21
`define SMN_BEAT_BYTES      32
`define SMN_BURST_MAX_BEATS 8
`define SMN_MAX_OUTSTANDING 32

// axi identifiers, one per source
`define SMN_ID_FETCH        3'd0
`define SMN_ID_ACT_LOAD     3'd1
`define SMN_ID_WEIGHT       3'd2
`define SMN_ID_ACT_STORE    3'd3
`define SMN_ID_RECORD       3'd4

// axi responses
`define SMN_RESP_OKAY       2'b00
`define SMN_RESP_EXOKAY     2'b01
`define SMN_RESP_SLVERR     2'b10
`define SMN_RESP_DECERR     2'b11

// scratchpad address fields
`define SMN_SPAD_PARAM_BIT  20
`define SMN_SPAD_GROUP_MSB  19
`define SMN_SPAD_GROUP_LSB  17
`define SMN_SPAD_ROW_MSB    16
`define SMN_SPAD_ROW_LSB    6
`define SMN_SPAD_LANE_MSB   5
`define SMN_SPAD_LANE_LSB   3
`define SMN_SPAD_GROUPS     8
`define SMN_SPAD_LANES      8
`define SMN_SPAD_WORD_W     64
`define SMN_SPAD_CHECK_W    8
`define SMN_SPAD_CODE_W     72
`define SMN_SPAD_MAX_DEPTH  2048
`define SMN_PARAM_DEPTH     2048
`define SMN_PARAM_WORD_MSB  13
`define SMN_SPAD_RD_LAT     5
`define SMN_WEIGHT_GROUPS   2
`define SMN_ACT_GROUP_FIRST 2

// parameter store layout, byte offsets
`define SMN_PARAM_GELU      14'h0000
`define SMN_PARAM_EXP       14'h0100
`define SMN_PARAM_FREE      14'h0200
`define SMN_TABLE_BYTES     256

// layer norm
`define SMN_LN_SUM_W        18
`define SMN_LN_VAR_W        34
`define SMN_LN_ROOT_W       32
`define SMN_LN_SHIFT_W      6
`define SMN_LN_PITCH_W      16
`define SMN_LN_CHUNK_W      5

// job sizes
`define SMN_SEQ_W           10
`define SMN_SEQ_MIN         8
`define SMN_SEQ_MAX         512
`define SMN_HIDDEN_W        11
`define SMN_HIDDEN_MIN      64
`define SMN_HIDDEN_MAX      1024
`define SMN_HIDDEN_STEP     64
`define SMN_HEADS_W         5
`define SMN_HEADS_MAX       16
`define SMN_FFN_W           13
`define SMN_FFN_MAX         4096
`define SMN_DIM_W           16
`define SMN_MASK_W          512
`define SMN_PSUM_ROWS       64
`define SMN_PSUM_ROW_W      6
`define SMN_MIN_PASS_ROWS   8
`define SMN_ACC_W           32
`define SMN_TAG_W           32
`define SMN_PROG_LEN_W      16
`define SMN_RING_IDX_W      16
`define SMN_RING_SLOT_BYTES 64

// ring slot layout, byte offsets
`define SMN_SLOT_DESC       6'd0
`define SMN_SLOT_RECORD     6'd32

// descriptor fields, 32-bit word index and bit range
`define SMN_DESC_TAG_WORD       0
`define SMN_DESC_PROG_LO_WORD   1
`define SMN_DESC_PROG_HI_WORD   2
`define SMN_DESC_MASK_LO_WORD   3
`define SMN_DESC_MASK_HI_WORD   4
`define SMN_DESC_SHAPE_WORD     5
`define SMN_DESC_WIDTH_WORD     6
`define SMN_DESC_FLAGS_WORD     7

// instructions are two beats of 32 bytes
`define SMN_INSTR_BYTES     64
`define SMN_INSTR_W         512
`define SMN_INSTR_ROWS_WORD 11
`define SMN_OPCODE_W        8
`define SMN_OP_LOAD         8'h01
`define SMN_OP_STORE        8'h02
`define SMN_OP_LOAD_PARAM   8'h03
`define SMN_OP_GEMM         8'h10
`define SMN_OP_QK           8'h11
`define SMN_OP_AV           8'h12
`define SMN_OP_SOFTMAX      8'h20
`define SMN_OP_LAYERNORM    8'h21
`define SMN_OP_BOUNDARY     8'h30
`define SMN_OP_END          8'h3f

// step fields from decode to the window, the tile sequencer and the ports
`define SMN_KIND_W          4
`define SMN_ROWS_W          16
`define SMN_ROW_BYTES_W     16
`define SMN_STRIDE_W        32
`define SMN_PITCH_W         16
`define SMN_CHUNK_W         10
`define SMN_TOTAL_W         11
`define SMN_SUB_BLOCKS_W    8
`define SMN_PAYLOAD_W       (`SMN_DIM_W + 5)
`define SMN_K_LINES_W       8
`define SMN_SUB_LINES_W     20
`define SMN_WT_TAG_W        16
`define SMN_FACTOR_W        32
`define SMN_SHIFT_W         6
`define SMN_RES_SCALE_W     8
`define SMN_PARAM_AW        14
`define SMN_LANE_COUNT_W    6

// scoreboard ranges in 32-byte lines, whose memory ends reach one past the
// last line address
`define SMN_SPAD_LINE_W     16
`define SMN_MEM_LO_W        35
`define SMN_MEM_LINE_W      36

// gemm flags
`define SMN_FLAG_GELU       0
`define SMN_FLAG_RESIDUAL   1

// array modes
`define SMN_MODE_W          2
`define SMN_MODE_8X4        2'd0
`define SMN_MODE_QK         2'd1
`define SMN_MODE_AV         2'd2

// unit identifiers
`define SMN_UNIT_W          4
`define SMN_UNIT_REGS       4'd0
`define SMN_UNIT_CMDQ       4'd1
`define SMN_UNIT_CMDPROC    4'd2
`define SMN_UNIT_DMA        4'd3
`define SMN_UNIT_SPAD       4'd4
`define SMN_UNIT_ARRAY      4'd5
`define SMN_UNIT_ACCUM      4'd6
`define SMN_UNIT_REQUANT    4'd7
`define SMN_UNIT_SOFTMAX    4'd8
`define SMN_UNIT_LAYERNORM  4'd9
`define SMN_UNIT_ERRMGR     4'd10
`define SMN_UNIT_SCRUBBER   4'd11

// event classes, taken from code bits [6:4]
`define SMN_CLASS_W         3
`define SMN_CLASS_CORRECTED 3'd0
`define SMN_CLASS_LOGGED    3'd1
`define SMN_CLASS_JOB       3'd2
`define SMN_CLASS_JOB_FINAL 3'd3
`define SMN_CLASS_ENGINE    3'd4

// event codes
`define SMN_CODE_W              8
`define SMN_EV_NONE             8'h00
`define SMN_EV_ECC_SINGLE       8'h01
`define SMN_EV_SATURATION       8'h02
`define SMN_EV_SCRUB_DOUBLE     8'h10
`define SMN_EV_ECC_DOUBLE       8'h20
`define SMN_EV_PSUM_PARITY      8'h21
`define SMN_EV_CRC_MISMATCH     8'h22
`define SMN_EV_TAG_MISMATCH     8'h23
`define SMN_EV_RD_SLVERR        8'h24
`define SMN_EV_RD_DECERR        8'h25
`define SMN_EV_WR_SLVERR        8'h26
`define SMN_EV_WR_DECERR        8'h27
`define SMN_EV_WATCHDOG         8'h28
`define SMN_EV_BAD_DESC         8'h30
`define SMN_EV_BAD_INSTR        8'h31
`define SMN_EV_NO_FIT           8'h32
`define SMN_EV_MASK_EMPTY       8'h33
`define SMN_EV_NOT_BUILT        8'h34
`define SMN_EV_AXI_TIMEOUT      8'h40
`define SMN_EV_RECORD_ERR       8'h41
`define SMN_EV_RESET_FAULT      8'h42

// job status
`define SMN_STATUS_W            8
`define SMN_STATUS_NONE         8'h00
`define SMN_STATUS_OK           8'h01
`define SMN_STATUS_FAILED       8'h02
`define SMN_STATUS_REJECTED     8'h03
`define SMN_STATUS_ABORTED      8'h04
`define SMN_STATUS_ENGINE_FAULT 8'h05
`define SMN_STATUS_ENGINE_RESET 8'h06

// register map, byte offsets
`define SMN_REG_ID              12'h000
`define SMN_REG_BUILD           12'h004
`define SMN_REG_CTRL            12'h008
`define SMN_REG_STATUS          12'h00c
`define SMN_REG_RING_BASE_LO    12'h010
`define SMN_REG_RING_BASE_HI    12'h014
`define SMN_REG_RING_SIZE       12'h018
`define SMN_REG_RING_HEAD       12'h01c
`define SMN_REG_RING_TAIL       12'h020
`define SMN_REG_RETRY_LIMIT     12'h024
`define SMN_REG_WATCHDOG        12'h028
`define SMN_REG_AXI_TIMEOUT     12'h02c
`define SMN_REG_IRQ_STATUS      12'h030
`define SMN_REG_IRQ_ENABLE      12'h034
`define SMN_REG_COAL_COUNT      12'h038
`define SMN_REG_COAL_TIMEOUT    12'h03c
`define SMN_REG_LAST_STATUS     12'h040
`define SMN_REG_LAST_TAG        12'h044
`define SMN_REG_JOBS_DONE       12'h048
`define SMN_REG_SAT_TOTAL       12'h04c
`define SMN_REG_ECC_CORR        12'h050
`define SMN_REG_ECC_ADDR        12'h054
`define SMN_REG_ARRAY_BUSY      12'h058
`define SMN_REG_GEMM_CYCLES     12'h05c
`define SMN_REG_JOB_CYCLES      12'h060
`define SMN_REG_FAULT_COUNT     12'h080
`define SMN_REG_FAULT_SEL       12'h084
`define SMN_REG_FAULT_INFO      12'h088
`define SMN_REG_FAULT_ADDR_LO   12'h08c
`define SMN_REG_FAULT_ADDR_HI   12'h090
`define SMN_REG_FAULT_JOB       12'h094
`define SMN_REG_FAULT_ACK       12'h098
`define SMN_REG_FAULT_LOST      12'h09c
`define SMN_REG_FAULT_DROPPED   12'h0a0

// identifier, version major.minor as two hex digits
`define SMN_ID_BLOCK_CODE       24'h534d4e
`define SMN_ID_VERSION          8'h01
`define SMN_ID_VALUE            {`SMN_ID_BLOCK_CODE, `SMN_ID_VERSION}

// fault log
`define SMN_FAULT_LOG_DEPTH     16
`define SMN_FAULT_LOG_AW        4

// error rewrite list and dropped-event count
`define SMN_ERW_DEPTH           8
`define SMN_EV_DROP_W           4

// ctrl bits
`define SMN_CTRL_ENABLE         0
`define SMN_CTRL_ENGINE_RESET   1
`define SMN_CTRL_ABORT          2

// status bits
`define SMN_STAT_SWEEP_DONE     0
`define SMN_STAT_BUSY           1
`define SMN_STAT_HALTED         2
`define SMN_STAT_RESETTING      3

// interrupt bits
`define SMN_IRQ_DONE            0
`define SMN_IRQ_FAULT           1

// reset values
`define SMN_RETRY_LIMIT_RESET   32'd2
`define SMN_WATCHDOG_RESET      32'd0
`define SMN_AXI_TIMEOUT_RESET   32'd4096
`define SMN_COAL_COUNT_RESET    32'd1

`endif
