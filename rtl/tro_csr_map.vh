// Register map of the register block: groups of words by word index
`ifndef TRO_CSR_MAP_VH
`define TRO_CSR_MAP_VH

// Group selects, one bit each
`define TRO_CSR_GROUPS 12
`define TRO_CSR_GLOBAL 0
`define TRO_CSR_PATH_CFG 1
`define TRO_CSR_PATH_STATUS 2
`define TRO_CSR_ROUTE 3
`define TRO_CSR_RESERVE 4
`define TRO_CSR_BUNDLE_STATUS 5
`define TRO_CSR_SETTING 6
`define TRO_CSR_PATH_CNT 7
`define TRO_CSR_BUNDLE_CNT 8
`define TRO_CSR_PATH_QUEUE 9
`define TRO_CSR_BACKLOG 10
`define TRO_CSR_RX_CNT 11

// First word of each group, aligned to its span of 2^SPAN_W words
`define TRO_CSR_GLOBAL_BASE 0
`define TRO_CSR_GLOBAL_SPAN_W 4
`define TRO_CSR_PATH_CFG_BASE 16
`define TRO_CSR_PATH_STATUS_BASE 24
`define TRO_CSR_PATH_SPAN_W 3
`define TRO_CSR_ROUTE_BASE 32
`define TRO_CSR_ROUTE_SPAN_W 4
`define TRO_CSR_RESERVE_BASE 48
`define TRO_CSR_RESERVE_SPAN_W 3
`define TRO_CSR_BUNDLE_STATUS_BASE 56
`define TRO_CSR_BUNDLE_STATUS_SPAN_W 2
`define TRO_CSR_SETTING_BASE 64
`define TRO_CSR_SETTING_SPAN_W 4
`define TRO_CSR_PATH_CNT_BASE 128
`define TRO_CSR_PATH_CNT_SPAN_W 7
`define TRO_CSR_BUNDLE_CNT_BASE 256
`define TRO_CSR_BUNDLE_CNT_SPAN_W 5
`define TRO_CSR_PATH_QUEUE_BASE 320
`define TRO_CSR_BACKLOG_BASE 336
`define TRO_CSR_RX_CNT_BASE 352
`define TRO_CSR_RX_CNT_SPAN_W 4

// Words of the global group
`define TRO_CSR_ID_WORD 0
`define TRO_CSR_VERSION_WORD 1
`define TRO_CSR_SIZES_WORD 2
`define TRO_CSR_STORE_SIZES_WORD 3
`define TRO_CSR_LEADER_WORD 4
`define TRO_CSR_IRQ_RAW_WORD 5
`define TRO_CSR_IRQ_ENABLE_WORD 6
`define TRO_CSR_IRQ_STATUS_WORD 7
`define TRO_CSR_ESC_STATUS_WORD 8
`define TRO_CSR_ESC_REFUSED_WORD 9
`define TRO_CSR_SOFT_STATUS_WORD 10

// Interrupt bits
`define TRO_CSR_IRQ_W 8

`endif
