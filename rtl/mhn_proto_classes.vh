// Completion classes that the protocol engine records at L4 and applies with its actions.

localparam CL_W = `MHN_PE_CLASS_W;
localparam [CL_W-1:0] CL_NONE = 5'd0;
localparam [CL_W-1:0] CL_READ_SH = 5'd1;
localparam [CL_W-1:0] CL_READ_UQ = 5'd2;
localparam [CL_W-1:0] CL_READ_ONCE = 5'd3;
localparam [CL_W-1:0] CL_READ_OMI = 5'd4;
localparam [CL_W-1:0] CL_MRU_DL = 5'd5;
localparam [CL_W-1:0] CL_CU = 5'd6;
localparam [CL_W-1:0] CL_MU = 5'd7;
localparam [CL_W-1:0] CL_CS = 5'd8;
localparam [CL_W-1:0] CL_CSP = 5'd9;
localparam [CL_W-1:0] CL_CSPS = 5'd10;
localparam [CL_W-1:0] CL_MI = 5'd11;
localparam [CL_W-1:0] CL_WU = 5'd12;
localparam [CL_W-1:0] CL_EVICT = 5'd13;
localparam [CL_W-1:0] CL_ATOMIC = 5'd14;
localparam [CL_W-1:0] CL_BI = 5'd15;
localparam [CL_W-1:0] CL_WU_STASH = 5'd16;  // WriteUnique*Stash with an offer out
localparam [CL_W-1:0] CL_WU_PULL = 5'd17;  // second lookup of a pulled offer
