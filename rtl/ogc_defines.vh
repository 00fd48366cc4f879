// Ogeechee-SCL shared definitions

`ifndef OGC_DEFINES_VH
`define OGC_DEFINES_VH

// Bus widths
`define OGC_AXI_DATA_W 128
`define OGC_AXI_STRB_W 16
`define OGC_AXI_ID_W 4
`define OGC_AXIL_ADDR_W 16
`define OGC_AXIL_DATA_W 32
`define OGC_MAX_BURST_BEATS 16
`define OGC_MAX_RD_OUTSTANDING 8

// DMA clients and their fixed AXI IDs
`define OGC_NUM_CLIENTS 5
`define OGC_CLIENT_JOBQ 0
`define OGC_CLIENT_RREC 1
`define OGC_CLIENT_COMB 2
`define OGC_CLIENT_RES 3
`define OGC_CLIENT_ENC 4
`define OGC_DMA_LEN_W 16

// Rings and job table
`define OGC_NUM_RINGS 4
`define OGC_RING_W 2
`define OGC_RING_IDX_W 8
`define OGC_RING_LOG2_MAX 8
`define OGC_CQ_IDX_W 10
`define OGC_CQ_LOG2_MAX 10
`define OGC_JOBS 16
`define OGC_JOB_W 4
`define OGC_RING_RESERVED 2
`define OGC_RING_MAX_WAITING 4
`define OGC_DESC_BYTES 64
`define OGC_CPL_BYTES 16

// Descriptor word 0
`define OGC_D0_OPCODE 3:0
`define OGC_D0_LOG2L 5:4
`define OGC_D0_IBIL 6
`define OGC_D0_LEAF 7
`define OGC_D0_SCALE 10:8
`define OGC_D0_ADAPT 11
`define OGC_D0_COMB_OP 13:12
`define OGC_D0_COMB_CTX 20:16
// Short-code decode (opcode 1, A of 11 or less), word 0: modulation order
`define OGC_D0_QM 27:24
// Search descriptor (opcode 4), word 0
`define OGC_D0_FULL 14
`define OGC_D0_NENT 27:24
`define OGC_D0_NRNTI 30:28
// Descriptor word 2
`define OGC_D2_A 10:0
`define OGC_D2_E 29:16
// Search descriptor, word 2: the two DCI sizes (A0 in OGC_D2_A)
`define OGC_D2_A1 26:16
// Descriptor word 3
`define OGC_D3_RNTI 15:0
`define OGC_D3_RNTI1 31:16
// Search descriptor, words 8 to 14: entry 2(w - 8) in bits 15:0 of word w,
// entry 2(w - 8) + 1 in bits 31:16. Word 15: RNTI2 in 15:0, RNTI3 in 31:16.
`define OGC_SE_CCE 6:0
`define OGC_SE_ALC 10:8
`define OGC_SE_SEL 12
// Packed entry between the job queues and the sequencer: {SEL, ALC, CCE}
`define OGC_SENT_W 11
`define OGC_SENT_CCE 6:0
`define OGC_SENT_ALC 9:7
`define OGC_SENT_SEL 10
`define OGC_SRCH_ENT_MAX 14
`define OGC_SRCH_ENT_W 4
`define OGC_SRCH_RNTI_MAX 4
`define OGC_SRCH_CCES 128
`define OGC_SRCH_CCE_LLRS 108
`define OGC_SRCH_ALC_MAX 4
`define OGC_SRCH_REC_BYTES 32
`define OGC_CRC24_W 24

// Completion record word 1
`define OGC_C1_INDEX 7:0
`define OGC_C1_RING 9:8
`define OGC_C1_STATUS 19:16
`define OGC_C1_CRC0 24
`define OGC_C1_CRC1 25
`define OGC_C1_SEG 26
`define OGC_C1_RETRY0 27
`define OGC_C1_RETRY1 28
// Completion record word 3 (search jobs)
`define OGC_C3_HITS 3:0
`define OGC_C3_EARLY 11:8
// Completion record word 3 (short-code decodes)
`define OGC_C3_CORR 10:0
`define OGC_C3_MARGIN 26:16
// Search hit record: word 0 and word 1 fields, payload from byte 8
`define OGC_HR0_ENTRY 3:0
`define OGC_HR0_RNTI 9:8
`define OGC_HR0_A 23:16
`define OGC_HR1_METRIC 11:0
`define OGC_HR_PAYLOAD_BYTE 8

// Opcodes
`define OGC_OP_W 4
`define OGC_OP_NOP 4'd0
`define OGC_OP_DECODE 4'd1
`define OGC_OP_ENC_DCI 4'd2
`define OGC_OP_ENC_BCH 4'd3
`define OGC_OP_SEARCH 4'd4

// Combining operations
`define OGC_COMB_NONE 2'd0
`define OGC_COMB_FIRST 2'd1
`define OGC_COMB_ACC 2'd2

// Completion status codes
`define OGC_STATUS_W 4
`define OGC_ST_OK 4'd0
`define OGC_ST_CRC_FAIL 4'd1
`define OGC_ST_INVALID 4'd2
`define OGC_ST_FETCH_ERR 4'd3
`define OGC_ST_READ_ERR 4'd4
`define OGC_ST_WRITE_ERR 4'd5
`define OGC_ST_ABORTED 4'd6
`define OGC_ST_COMB_ERR 4'd7
`define OGC_NUM_STATUS 8

// Code parameters
`define OGC_A_W 11
`define OGC_E_W 14
`define OGC_K_W 11
`define OGC_LOG2N_W 4
`define OGC_POS_W 10
`define OGC_E_MAX 8192
`define OGC_DEC_A_MIN 12
`define OGC_SHORT_A_MIN 1
`define OGC_SHORT_A_MAX 11
`define OGC_SHORT_A_W 4
`define OGC_QM_W 4
`define OGC_SHORT_CORR_W 11
`define OGC_SHORT_CYC_W 10
`define OGC_SHORT_ACC_W 21
`define OGC_SHORT_POS 32
`define OGC_DEC_A_MAX 1706
`define OGC_DCI_A_MIN 12
`define OGC_DCI_A_MAX 140
`define OGC_BCH_A 32
`define OGC_DEC_NMAX_LOG2 10
`define OGC_ENC_NMAX_LOG2 9
`define OGC_NPC 3

// Soft-combining store
`define OGC_COMB_CTXS 32
`define OGC_COMB_CTX_W 5
`define OGC_COMB_CTX_BYTES 2048
`define OGC_COMB_CW_OFFSET 1024
`define OGC_COMB_TICK_W 16
`define OGC_COMB_COUNT_W 4
// Job end codes from the sequencer to the combining store
`define OGC_COMB_END_RELEASE 2'd0
`define OGC_COMB_END_FREE 2'd1
`define OGC_COMB_END_KEEP 2'd2
// Context state word (COMB_CTX register, word 0)
`define OGC_CTX_VALID 0
`define OGC_CTX_BUSY 1
`define OGC_CTX_SEG 2
`define OGC_CTX_SCALE 6:4
`define OGC_CTX_LOG2N 11:8
`define OGC_CTX_COUNT 15:12
`define OGC_CTX_E 29:16

// Rate-matching modes
`define OGC_RM_REPEAT 2'd0
`define OGC_RM_PUNCTURE 2'd1
`define OGC_RM_SHORTEN 2'd2

// Code-construction requesters and mask targets
`define OGC_CC_SLOT0 2'd0
`define OGC_CC_SLOT1 2'd1
`define OGC_CC_ENC 2'd2

// LLR formats
`define OGC_LLR_IN_W 8
`define OGC_LLR_CH_W 6
`define OGC_LLR_CH_MAX 31
`define OGC_LLR_W 8
`define OGC_LLR_MAX 127
`define OGC_PM_W 12
`define OGC_PM_MAX 4095
`define OGC_LEAF_FROZEN 2'd0
`define OGC_LEAF_INFO 2'd1
`define OGC_LEAF_PC 2'd2

// Simplified nodes: node penalty width (512 leaves x 127) and mask-word flags
`define OGC_NODE_PEN_W 16
`define OGC_MASK_FLAG_ZERO 0
`define OGC_MASK_FLAG_LAST 1
`define OGC_MASK_FLAGS_W 64

// Channel buffer and mask RAM geometry
`define OGC_CHAN_ROWS 32
`define OGC_CHAN_ROW_W 192
`define OGC_CHAN_ROW_AW 5
`define OGC_MASK_WORDS 32
`define OGC_MASK_AW 5

// Register map (byte addresses)
`define OGC_REG_ID 16'h0000
`define OGC_REG_BUILD 16'h0004
`define OGC_REG_IRQ_STATUS 16'h0010
`define OGC_REG_IRQ_MASK 16'h0014
`define OGC_REG_FATAL 16'h0018
`define OGC_REG_CQ_BASE_LO 16'h0020
`define OGC_REG_CQ_BASE_HI 16'h0024
`define OGC_REG_CQ_LOG2SIZE 16'h0028
`define OGC_REG_CQ_PROD 16'h002C
`define OGC_REG_CQ_CONS 16'h0030
`define OGC_REG_ABORT_REQ 16'h0040
`define OGC_REG_ABORT_STATUS 16'h0044
`define OGC_REG_COMB_BASE_LO 16'h0050
`define OGC_REG_COMB_BASE_HI 16'h0054
`define OGC_REG_COMB_TIMEOUT 16'h0058
`define OGC_REG_SLOT_TICK 16'h005C
`define OGC_REG_LAST_DEC_CYC 16'h0060
`define OGC_REG_COMB_CTX_BASE 16'h0400
`define OGC_REG_COMB_CTX_STRIDE 16'h0008
`define OGC_REG_COMB_CTX_END 16'h04FF
`define OGC_REG_RING_BASE 16'h0100
`define OGC_REG_RING_STRIDE 16'h0020
`define OGC_RING_BASE_LO 5'h00
`define OGC_RING_BASE_HI 5'h04
`define OGC_RING_LOG2SIZE 5'h08
`define OGC_RING_PROD 5'h0C
`define OGC_RING_CONS 5'h10
`define OGC_RING_CTRL 5'h14
`define OGC_RING_STATUS 5'h18
`define OGC_REG_CNT_BASE 16'h0200
`define OGC_REG_CNT_DESC_ERR 16'h0220
`define OGC_REG_CNT_RD_ERR 16'h0224
`define OGC_REG_CNT_WR_ERR 16'h0228
`define OGC_REG_CNT_RETRY 16'h022C
`define OGC_REG_CNT_SRCH_ENT 16'h0230
`define OGC_REG_CNT_SRCH_EARLY 16'h0234
`define OGC_REG_CNT_SRCH_HIT 16'h0238
`define OGC_REG_CNT_SHORT 16'h023C
`define OGC_REG_MAP_VERSION 16'd4
`define OGC_ID_VALUE 32'h4F474353

// Interrupt status bits
`define OGC_IRQ_CPL 0
`define OGC_IRQ_HALT_LO 1
`define OGC_IRQ_HALT_HI 4
`define OGC_IRQ_FATAL 5
`define OGC_IRQ_ABORT 6
`define OGC_IRQ_W 7

// AXI response codes
`define OGC_RESP_OKAY 2'b00
`define OGC_RESP_EXOKAY 2'b01
`define OGC_RESP_SLVERR 2'b10
`define OGC_RESP_DECERR 2'b11

`endif
