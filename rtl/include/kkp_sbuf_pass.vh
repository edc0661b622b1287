// ============================================================================
// kkp_sbuf_pass.vh : worst-case pass lengths of the scheduler
// ============================================================================

// Included inside kkp_sbuf_sched, where LANES is in scope. Every length runs
// from the cycle of a pass's start to the cycle of its end.

// Column data returns three cycles after the grant, one more than the
// decoder's own cycle counts assume, because of the combine stage. That adds
// one cycle to the load and one to the first re-read of the write-out, whose
// later columns overlap in the decoder's pipeline.

// ---------------------------------------------------------------------------
// Decoder pass
// ---------------------------------------------------------------------------
localparam integer PASS_LOAD      = 103;  // dj_start to the first edge read
localparam integer PASS_ITER      = 279;  // one local iteration, one circulant a cycle
localparam integer PASS_DRAIN     = 35;   // last edge read to the last APP write
localparam integer PASS_DW_FIRST  = 8;    // last APP write to the first dw handshake
localparam integer PASS_DX_FIRST  = 12;   // last APP write to the first dx handshake
localparam integer PASS_SWEEP     = 290;  // last handshake to dj_done, sweep included
localparam integer PASS_ROUND     = 4;    // LLR port round while the feed shares the slot

// A pass that is not the last writes 96 extrinsic columns at one per port
// round, and its first may wait most of a round for its turn.
localparam integer PASS_DEC_TAIL  = PASS_DX_FIRST + (KKP_COLS - 1) * PASS_ROUND
                                  + (PASS_ROUND - 1) + PASS_SWEEP;
localparam integer PASS_FIN_TAIL  = PASS_DW_FIRST + (KKP_INFO_COLS - 1) + PASS_SWEEP;
localparam integer PASS_DEC_FIXED = PASS_LOAD + PASS_DRAIN + PASS_DEC_TAIL;
localparam integer PASS_FIN_FIXED = PASS_LOAD + PASS_DRAIN + PASS_FIN_TAIL;

// ---------------------------------------------------------------------------
// Iterative detector pass
// ---------------------------------------------------------------------------
localparam integer PASS_IT_SETUP  = 19;     // feed steps of a split sector
localparam integer PASS_IT_BAUDS  = 37504;  // samples region of a slot
localparam integer PASS_IT_LAT    = (LANES == 8) ? 128 : 148;

// Groups of both fragments, the skip into fragment 1's first column, the
// detector's latency, and one port round at the first read of each fragment
// and at the last column write.
localparam integer PASS_IT        = PASS_IT_SETUP + (PASS_IT_BAUDS + KKP_Z) / LANES
                                  + PASS_IT_LAT + 3 * (PASS_ROUND - 1);

// ---------------------------------------------------------------------------
// Release
// ---------------------------------------------------------------------------
localparam integer PASS_RELEASE   = 520;  // 512 beats, status word and the lead-in

// A pull-in ends the oldest sector this much earlier than the release alone
// needs, beside the T/64 by which a sector runs short on a fast disk, so its
// slot is free before the next whole sector's descriptor.
localparam integer PASS_PULL_MARGIN = 16;

// The deadline counts from a sector's last packed group, which trails its last
// ADC sample by the front end's delay line and stages and by timing recovery,
// the equalizer and the gearbox. The allowance takes the delay line and 48
// cycles for the rest.
localparam integer PASS_PATH      = KKP_DLY_SAMPLES / LANES + KKP_DLY_EXTRA + 48;
