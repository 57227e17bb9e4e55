// decoder operand formats
localparam [3:0] FMT_NONE = 4'd0;
localparam [3:0] FMT_U = 4'd1;
localparam [3:0] FMT_J = 4'd2;
localparam [3:0] FMT_I = 4'd3;
localparam [3:0] FMT_SHIFT = 4'd4;
localparam [3:0] FMT_S = 4'd5;
localparam [3:0] FMT_B = 4'd6;
localparam [3:0] FMT_R = 4'd7;
localparam [3:0] FMT_R1 = 4'd8;
localparam [3:0] FMT_R4 = 4'd9;
localparam [3:0] FMT_FENCE = 4'd10;
localparam [3:0] FMT_CSR = 4'd11;
localparam [3:0] FMT_CSRI = 4'd12;
localparam [3:0] FMT_AMO = 4'd13;
localparam [3:0] FMT_LR = 4'd14;
localparam [3:0] FMT_RS = 4'd15;
