// Troilite-LL shared definitions
`ifndef TRO_DEFS_VH
`define TRO_DEFS_VH

// Top sizes
`define TRO_PATHS 8
`define TRO_PATH_ID_W 3
`define TRO_BUNDLES 4
`define TRO_BUNDLE_ID_W 2
`define TRO_POSITIONS 4
`define TRO_POSITION_W 2
`define TRO_VCS 2
`define TRO_STORE_SLOTS 512
`define TRO_SLOT_ID_W 9
`define TRO_REPLAY_ENTRIES 32
`define TRO_REPLAY_ID_W 5
`define TRO_ESC_ENTRIES 4
`define TRO_SOFT_DECODERS 2
`define TRO_NODES 16
`define TRO_NODE_W 4

// PHY lanes and beats
`define TRO_LANES 4
`define TRO_LANE_W 128
`define TRO_BEAT_W 512
`define TRO_REL_W 3
`define TRO_LANE_REL_W 384
`define TRO_BEAT_REL_W 1536
`define TRO_HOLD_W 2048
`define TRO_BLOCK_BEATS 8
`define TRO_BEAT_IDX_W 3

// Alignment markers
`define TRO_AM_DATA_BEATS 1024
`define TRO_AM_COUNT_W 10
`define TRO_AM_MATCH_MAX 8
`define TRO_AM_LOSS_MISSES 3
`define TRO_DESKEW_MAX 16
`define TRO_AM_LANE0 128'h11d827977f8e666740651d7c0aa8b9b9
`define TRO_AM_LANE1 128'hee5112e0a98b4abe0debcba7329a6925
`define TRO_AM_LANE2 128'h6c4513c9919ddf130465baf8f0b46af1
`define TRO_AM_LANE3 128'he78986cd17aa49859d0eb3cc57424e1f

// Product code: 64x64 block of (64,57) extended Hamming rows and columns
`define TRO_CODE_N 64
`define TRO_CODE_K 57
`define TRO_CODE_PARITY 6
`define TRO_ROW_W 64
`define TRO_ROWS_PER_BEAT 8
`define TRO_SYND_W 7
`define TRO_HAMMING_POLY 7'b1000011
`define TRO_LAST_INFO_ROW 56
`define TRO_LAST_ROW_FRAME_COLS 8

// Frame beats: eight rows of 57 information bits
`define TRO_FRAME_BEAT_W 456
`define TRO_FRAME_BEATS 8
`define TRO_FRAME_LAST_BEAT_W 8
`define TRO_FRAME_BITS 3200
`define TRO_FRAME_BYTES 400
`define TRO_CRC_COVER_BYTES 396

// Frame layout
`define TRO_HDR_W 64
`define TRO_SLOTS 6
`define TRO_SLOT_W 512
`define TRO_PAYLOAD_LSB 64
`define TRO_PAYLOAD_W 3072
`define TRO_TRAILER_LSB 3136
`define TRO_LINK_STATE_LSB 3136
`define TRO_LINK_STATE_W 32
`define TRO_CRC_LSB 3168
`define TRO_CRC_W 32
`define TRO_CRC_RESIDUE 32'h2144df1c
`define TRO_CRC_INIT 32'hffffffff

// Header fields, frame bit positions
`define TRO_HDR_KIND 1:0
`define TRO_HDR_EPOCH 2
`define TRO_HDR_PSN 9:3
`define TRO_HDR_BSN 19:10
`define TRO_HDR_VC 20
`define TRO_HDR_DEST 24:21
`define TRO_HDR_ACK_PATH 26:25
`define TRO_HDR_ACK_EPOCH 27
`define TRO_HDR_ACK_BASE 34:28
`define TRO_HDR_ACK_NAK 35
`define TRO_HDR_ACK_CHUNK 38:36
`define TRO_HDR_ACK_MAP 46:39
`define TRO_HDR_CREDIT_VC 47
`define TRO_HDR_CREDIT_COUNT 57:48
`define TRO_HDR_RX_HEALTH 61:58
`define TRO_HDR_RESERVED 63:62

`define TRO_KIND_W 2
`define TRO_KIND_DATA 2'd0
`define TRO_KIND_CONTROL 2'd1

// Sequence spaces
`define TRO_PSN_W 7
`define TRO_PSN_WINDOW 64
`define TRO_ACK_CHUNK_W 3
`define TRO_ACK_MAP_W 8
`define TRO_BSN_W 10
`define TRO_BSN_WINDOW 256
`define TRO_BSN_AHEAD_MAX 512
`define TRO_CREDIT_W 10
`define TRO_VC_REQUEST 1'b0
`define TRO_VC_RESPONSE 1'b1

// Link-state word, offsets within the 32-bit word
`define TRO_LS_PATH_W 4
`define TRO_LS_PARK 0
`define TRO_LS_TX_STATE 2:1
`define TRO_LS_RESTART 3
`define TRO_LS_COUNTER 23:16
`define TRO_LS_PSN_LOW 30:24
`define TRO_LS_INIT 31
`define TRO_LS_COUNTER_W 8

`define TRO_TX_STATE_W 2
`define TRO_TX_DOWN 2'd0
`define TRO_TX_UP 2'd1
`define TRO_TX_DRAINING 2'd2
`define TRO_TX_DRAINED 2'd3

// Control flit content, offsets from the start of the payload
`define TRO_CTL_RECORD_W 128
`define TRO_CTL_REC_VALID 0
`define TRO_CTL_REC_EPOCH 1
`define TRO_CTL_REC_BASE 8:2
`define TRO_CTL_REC_NAK 9
`define TRO_CTL_REC_MAP 73:10
`define TRO_CTL_INFO_LSB 512
`define TRO_CTL_CREDIT_REQ 9:0
`define TRO_CTL_CREDIT_RSP 25:16
`define TRO_CTL_NEXT_PSN 38:32
`define TRO_CTL_BUNDLE 41:40
`define TRO_CTL_POSITION 43:42
`define TRO_CTL_RESTART_REQ 44
`define TRO_CTL_RESTART_ACK 45
`define TRO_CTL_INIT_REQ 46
`define TRO_CTL_INIT_ACK 47
`define TRO_CTL_EPOCH 48

// Path states
`define TRO_PSTATE_W 3
`define TRO_PSTATE_DOWN 3'd0
`define TRO_PSTATE_WAKING 3'd1
`define TRO_PSTATE_ACTIVE 3'd2
`define TRO_PSTATE_DEGRADED 3'd3
`define TRO_PSTATE_DRAINING 3'd4
`define TRO_PSTATE_STANDBY 3'd5

// Soft decoder fixed point
`define TRO_LLR_W 5
`define TRO_CHANNEL_W 4
`define TRO_LR 4
`define TRO_TEST_VECTORS 16
`define TRO_SISO_UNITS 4
`define TRO_HALF_ITERATIONS 8
`define TRO_SOFT_CYCLES 256
// alpha and beta in eighths, half-iteration h in bits 4(h-1) upward
`define TRO_SOFT_ALPHA_EIGHTHS 32'h8887_6422
`define TRO_SOFT_BETA_EIGHTHS 32'h8888_6532

// Escalation tag
`define TRO_CORRECTED_W 8
`define TRO_ARRIVAL_W 4
`define TRO_ESC_TAG_W 8
`define TRO_SOFT_TAG_W 11

// ACK record between link receive and the replay buffers
`define TRO_GEN_W 2
`define TRO_REC_EPOCH 0
`define TRO_REC_BASE 7:1
`define TRO_REC_NAK 8
`define TRO_REC_MAP 72:9
`define TRO_REC_MASK 136:73
`define TRO_REC_W 137

// Receive window state offered to the bundle's transmitters
`define TRO_WIN_EPOCH 0
`define TRO_WIN_BASE 7:1
`define TRO_WIN_NAK 8
`define TRO_WIN_MAP 72:9
`define TRO_WIN_CHANGED 73
`define TRO_WIN_VALID 74
`define TRO_WIN_W 75

// Flit descriptor from the switch to a path transmitter
`define TRO_DESC_SLOT 8:0
`define TRO_DESC_VC 9
`define TRO_DESC_BSN 19:10
`define TRO_DESC_DEST 23:20
`define TRO_DESC_BUNDLE 25:24
`define TRO_DESC_W 26

// Replay reference to a data entry of any path
`define TRO_REF_PATH 2:0
`define TRO_REF_ENTRY 7:3
`define TRO_REF_GEN 9:8
`define TRO_REF_W 10

// Flit store commit and its outcome
`define TRO_COMMIT_BUNDLE 1:0
`define TRO_COMMIT_VC 2
`define TRO_COMMIT_BSN 12:3
`define TRO_COMMIT_DEST 16:13
`define TRO_COMMIT_W 17
`define TRO_OUTCOME_W 2
`define TRO_OUTCOME_STORED 2'd0
`define TRO_OUTCOME_DUPLICATE 2'd1
`define TRO_OUTCOME_BEYOND 2'd2
`define TRO_OUTCOME_OLD 2'd3

// Release from the flit store to the switch
`define TRO_RELEASE_SLOT 8:0
`define TRO_RELEASE_IN_BUNDLE 10:9
`define TRO_RELEASE_VC 11
`define TRO_RELEASE_OUT_BUNDLE 13:12
`define TRO_RELEASE_DEST 17:14
`define TRO_RELEASE_W 18

// Soft decoder result event to a path's link receive
`define TRO_SOFT_ARRIVAL 3:0
`define TRO_SOFT_EPOCH 4
`define TRO_SOFT_PSN 11:5
`define TRO_SOFT_DATA 12
`define TRO_SOFT_OK 13
`define TRO_SOFT_EVENT_W 14

// Health event weights
`define TRO_WEIGHT_W 5
`define TRO_HEALTH_W 16
`define TRO_EVENT_AMOUNT_W 8
`define TRO_STORE_BEATS 6

// Arrays up to this size stay in flops, larger ones map to RAM macros
`define TRO_RAM_FLOP_MAX_BITS 4096

// Registers
`define TRO_APB_ADDR_W 12
`define TRO_APB_DATA_W 32

`endif
