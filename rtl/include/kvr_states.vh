// Die states and override priorities.

// DIE STATE
localparam KVR_STATE_W = 3;
localparam [KVR_STATE_W-1:0] KVR_ST_LISTEN = 3'd0;
localparam [KVR_STATE_W-1:0] KVR_ST_CONTEND = 3'd1;
localparam [KVR_STATE_W-1:0] KVR_ST_RING = 3'd2;
localparam [KVR_STATE_W-1:0] KVR_ST_CHARGE = 3'd3;
localparam [KVR_STATE_W-1:0] KVR_ST_START = 3'd4;
localparam [KVR_STATE_W-1:0] KVR_ST_RUN = 3'd5;
localparam [KVR_STATE_W-1:0] KVR_ST_JOIN = 3'd6;
localparam [KVR_STATE_W-1:0] KVR_ST_FOLLOW = 3'd7;  // follows a starter, no index yet

// PWM PIN CODES
localparam [1:0] KVR_PWM_TRI = 2'b00;
localparam [1:0] KVR_PWM_LOW = 2'b01;
localparam [1:0] KVR_PWM_HIGH = 2'b10;
