// ============================================================================
// kkp_ldpc_defs.vh : LDPC decoder widths and limits
// ============================================================================

// ---------------------------------------------------------------------------
// Message widths
// ---------------------------------------------------------------------------
localparam integer DC_APP_W    = 8;     // APP and variable message, signed
localparam integer DC_MAG_W    = 5;     // check-message magnitude
localparam integer DC_POS_W    = 5;     // edge position in a layer
localparam integer DC_CH_W     = 6;     // channel and extrinsic LLR, signed
localparam integer DC_NORM_W   = 2 * DC_MAG_W + DC_POS_W;  // stored per row
localparam integer DC_APP_MAX  = 127;   // APP and variable message clamp
localparam integer DC_MAG_MAX  = 31;    // magnitude clip before min finding
localparam integer DC_EXT_MAX  = 31;    // extrinsic LLR clamp

// ---------------------------------------------------------------------------
// Addresses and counters
// ---------------------------------------------------------------------------
localparam integer DC_EDGE_W   = 9;     // edge index, 0 to 278
localparam integer DC_SHIFT_W  = 9;     // circulant shift, 0 to 383
localparam integer DC_LAYER_W  = 4;
localparam integer DC_ITER_W   = 4;
localparam integer DC_FIFO_AW  = 6;     // variable FIFO address
localparam integer DC_OUT_DEPTH = 16;   // dx and dw output FIFOs
localparam integer DC_CRED_W   = 5;
localparam integer DC_OUT_AHEAD = 16;   // dx and dw entries in flight
