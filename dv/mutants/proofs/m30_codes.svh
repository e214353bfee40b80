// The codes are copied from chv_defs.vh, because the harness is read without the RTL's
// include path.
localparam [1:0] CODE_COMMITTED = 2'd2;
localparam [1:0] CODE_FAILED = 2'd3;
localparam [7:0] ERR_NONE = 8'h00;
