// Alberta-PTW walk states and result kinds

// Walk states
localparam ST_W = 4;
localparam ST_FREE = 4'd0;
localparam ST_LOOKUP = 4'd1;
localparam ST_LK_WAIT = 4'd2;
localparam ST_STEP = 4'd3;
localparam ST_LB_WAIT = 4'd4;
localparam ST_BEAT = 4'd5;
localparam ST_RETRY = 4'd6;
localparam ST_CHECK = 4'd7;
localparam ST_AMO = 4'd8;
localparam ST_AMO_WAIT = 4'd9;
localparam ST_RESULT = 4'd10;

// Result kinds
localparam KIND_DONE = 1'b0;
localparam KIND_REDO = 1'b1;
