// Shared widths and fixed-point formats of the Keynsham-VR die.

// TIME AND COUNTS
localparam KVR_FRAC_W = 8;  // fractional bits of periods, offsets, on-times
localparam KVR_COUNT_W = 10;  // integer counts within a frame
localparam KVR_TIME_W = KVR_COUNT_W + KVR_FRAC_W;  // 10.8 fixed point
localparam KVR_MIN_TIME_W = 8;  // minimum on and off times, cycles
localparam KVR_TRIM_W = 12;  // signed on-time trim, 1/256 count LSB

// SAMPLES
localparam KVR_ISENSE_W = 10;
localparam KVR_ISENSE_ABSENT = 10'd1023;
localparam KVR_VERR_W = 9;  // signed, reference minus output

// VOLTAGE LOOP
localparam KVR_GAIN_W = 16;  // unsigned, 2^-12 count per error LSB
localparam KVR_INTEG_W = 32;  // signed, 2^-12 count LSB
localparam KVR_INTEG_SHIFT = 4;  // integrator LSB to on-time LSB
localparam KVR_SHARE_ERR_W = 16;  // signed, added to the integrator per sample

// STACK
localparam KVR_DIE_W = 3;
localparam KVR_NDIE_W = 4;  // die count 0 to 8
localparam KVR_PHASE_W = 5;  // global phase number or slot
localparam KVR_NPHASE_W = 6;  // phase count 0 to 32
localparam KVR_EPOCH_W = 5;
localparam KVR_FRAME_NUM_W = 16;
localparam KVR_NONCE_W = 32;
localparam KVR_CHARGE_W = 18;  // charge time, cycles
localparam KVR_CHARGE_ABSENT = 18'h3ffff;
localparam KVR_CURRENT_SUM_W = 12;  // sum of up to four phase averages

// REGISTER PORT
localparam KVR_APB_ADDR_W = 12;
localparam KVR_APB_DATA_W = 32;
