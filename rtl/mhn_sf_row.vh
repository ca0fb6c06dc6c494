// Snoop filter row layout and line address fields.
`ifndef MHN_SF_ROW_VH
`define MHN_SF_ROW_VH

// LINE ADDRESS FIELDS (line address bit n is PA bit n+6)
`define MHN_SF_LINE_LOW 2:0     // PA[8:6], rebuilt from the slice hash
`define MHN_SF_LINE_SET 14:3    // PA[20:9]
`define MHN_SF_LINE_TAG 41:15   // PA[47:21]
`define MHN_SF_LOW_W 3
`define MHN_SF_SET_ROW 11:3    // bank row, PA[20:12]

// WAY ENTRY
`define MHN_SF_E_W 49
`define MHN_SF_E_TAG 26:0
`define MHN_SF_E_VALID 27
`define MHN_SF_E_PRES 43:28
`define MHN_SF_E_OWNV 44
`define MHN_SF_E_OWNER 48:45
`define MHN_SF_E_OWNER_LSB 45

// SET ROW (twelve way entries, then one not-recently-used bit per way)
`define MHN_SF_NRU_LSB 588
`define MHN_SF_RAM_W 600

// WRITE QUEUE
`define MHN_SF_WQ_IDX_W 3
`define MHN_SF_WQ_CNT_W 4

`endif
