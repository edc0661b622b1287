// ============================================================================
// kkp_tb_servo_lat.svh : servo latencies of the numerics chapter
// ============================================================================

// Cycles from the named sample's ADC cycle to the word on m_servo
localparam int SV_LAT_PES_FOUND   = 33;  // last sample of burst D
localparam int SV_LAT_PES_MISSING = 26;  // sample WE
localparam int SV_LAT_RRO_FIELD   = 11;  // sample q + 32 (B + 1)
localparam int SV_LAT_RRO_NOCROSS = 11;  // sample p + RE
localparam int SV_LAT_RRO_GATE    = 11;  // first low cycle of servo_gate

// Cycles from the same samples to the demodulator's command ready
localparam int SV_RDY_AFTER_PES   = 16;  // fields disabled, last sample of burst D
localparam int SV_RDY_AFTER_WE    = 9;   // mark missing, sample WE
localparam int SV_RDY_AFTER_RRO   = 9;   // fields enabled, end of the RRO field

// Limit of the requirements for both words
localparam int SV_LAT_LIMIT       = 48;
