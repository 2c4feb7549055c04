// Family bus widths and read descriptor

`ifndef ILL_AXI_DEFS_VH
`define ILL_AXI_DEFS_VH

// Bus widths
`define ILL_ADDR_W 40
`define ILL_AXI_DATA_W 128
`define ILL_AXI_STRB_W 16
`define ILL_AXI_ID_W 4

// AXI encodings
`define ILL_AXI_SIZE_16B 3'd4
`define ILL_AXI_BURST_INCR 2'b01
`define ILL_AXI_CACHE_NORMAL 4'b0011
`define ILL_AXI_RESP_OKAY 2'b00
`define ILL_AXI_MAX_BEATS 16
`define ILL_AXI_MAX_READS 16
`define ILL_AXI_MAX_WRITES 16
`define ILL_AXI_BOUNDARY_BITS 12

// Read descriptor, client to 2-D read engine
`define ILL_RDD_ADDR 39:0
`define ILL_RDD_STRIDE 63:40
`define ILL_RDD_BYTES 78:64
`define ILL_RDD_LINES 88:79
`define ILL_RDD_W 89

// Read descriptor field widths and longest line
`define ILL_RDD_STRIDE_W 24
`define ILL_RDD_BYTES_W 15
`define ILL_RDD_LINES_W 10
`define ILL_RDD_MAX_BYTES 16384

`endif
