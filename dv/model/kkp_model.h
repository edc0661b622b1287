/* ============================================================================
 * kkp_model.h : reference model interface for the testbench
 * ============================================================================
 *
 * Every function below can be imported over DPI-C as written. A model handle is
 * a chandle, "long long" is longint, "double" is real, "const char *" is string
 * and "unsigned int *" is an output bit vector (svBitVecVal).
 *
 *   import "DPI-C" function chandle kkp_model_new(int readers, int lanes, int slots);
 *   import "DPI-C" function int     kkp_model_line(chandle m, string line);
 *   import "DPI-C" function int     kkp_model_next(chandle m, output int kind,
 *                                                  output longint a, output longint b);
 *   import "DPI-C" function int     kkp_model_step(chandle m, int accepted,
 *                                                  output bit [127:0] adc, output int gates);
 *   ...
 *
 * Script lines are fed in order. Each line turns into register accesses and
 * command words, which the testbench takes with kkp_model_next in that order,
 * and into fragments on the model's time line, which kkp_model_step plays out
 * cycle by cycle. Expected results are queued in the order the block must
 * deliver them and are taken with the kkp_model_exp_* functions.
 *
 * Script lines (fields in any order, optional ones in brackets):
 *
 *   zone N ratio=R target=T budget=B [freeze=F] [valid=V] [step=S]
 *        [seed0=w0,...,w11] [seed1=w0,...,w11] [queued=K]
 *       Step is round(2^22 / R). T is pr2 (1, 2, 1), gpr1 (1, 0.5, 0),
 *       gpr2 (1, 1, 0.25), gpr3 (1, 1.25, 0.375) or three numbers. The seed
 *       taps are reals (LSB 1/64); the default seed is 1.0 on reader 0's
 *       cursor tap 3 and 0 elsewhere. Writes ZONE_W0 to ZONE_W7, then
 *       ZONE_CMD with the entry number.
 *   zone N ... queued=K
 *       As above, for a write that completes while the last K reads or
 *       writes fed (each of entry N and legal) wait in the queue, so that
 *       they take the new entry at their dispatch. An entry that is not
 *       valid makes them illegal: they keep the zone port of the command
 *       before them, a write still takes its beats and drives no NRZ, and
 *       every sector reports failed with the illegal flag.
 *   read zone=N count=C [split=S@B] [lba=L] [keep] [avg] [take=T]
 *   write zone=N count=C [split=S@B] [lba=L] [take=T]
 *       The default LBA is N * 65536. User data is a fixed function of the
 *       LBA and the data seed. keep and avg set bits 22 and 21 of the first
 *       command word (see "Soft averaging" below). A read with either of
 *       them and a count other than 1 is illegal. A write takes neither.
 *       take places the first gate T steps (1 to 4,096) after the step in
 *       which accepted first counts the command, in place of the channel's
 *       idle span. A testbench that drives each step's gates at the edge
 *       where it counted the command then has the gate sampled high T
 *       cycles after the edge that took the last command word. This holds
 *       only when the command starts at once, with no earlier command
 *       still playing.
 *   write zone=N count=C [split=S@B] [lba=L] stop=F
 *   read zone=N count=C [split=S@B] [lba=L] stop=F
 *       A command whose fragments from F on get no gate, so that an abort or
 *       the timeout ends it. Its write sectors whose last fragment has no
 *       gate are expected to report aborted. Its read sectors whose first
 *       fragment has no gate are expected to report aborted with zero data
 *       beats. A read may not stop between the parts of its split sector.
 *   servo wedge=W [track=T] [pos=P] [width=R] [shift=S] [mark=on|off]
 *         [ta=START,LEN,AMP] [rro=R,W] [rro_parity=read|write|both]
 *         [rro_mark=on|erased] [drop=N]
 *       A servo command and the wedge it reads, in the format of the servo
 *       registers as the script has left them. The wedge carries track ID T
 *       (default 0) in Gray code. The reader, R tracks wide (default 1.0),
 *       sits P tracks off T's centre toward T + 1 (-1 to 1, default 0).
 *       The pattern lies S samples later than nominal behind the servo
 *       gate (default 0) plus a random fraction of a sample. mark=off
 *       records preamble where the address mark belongs. ta adds an
 *       asperity of AMP volts from wedge sample START for LEN samples. The
 *       wedge is read back as Lorentzian pulses at the channel's density,
 *       noise, jitter, offset, DC and asymmetry, whatever the media. It
 *       plays in the next wedge window of a read or write once the command
 *       has been taken, or on its own when its turn comes first. The servo
 *       registers are those of the script at the command. The block samples
 *       them when the wedge starts, so a servo register written after a
 *       servo command reaches that command's wedge in the block and not in
 *       the model.
 *       rro records the RRO fields after burst D on every track: the pad,
 *       the RRO mark of SV_RMARK and the read value R and write value W as
 *       SV_RRO.BITS dibits each with its even parity dibit. R and W must
 *       fit that many bits as two's complement numbers. Without rro the
 *       medium after burst D is erased. rro_parity records the wrong parity
 *       dibit for the read value, the write value or both, and
 *       rro_mark=erased leaves the RRO mark erased. drop lowers servo_gate
 *       from the cycle that carries wedge sample N (N at least 64), so a
 *       drop before the RRO field's end gives the RRO word of a gate fall.
 *   stats read
 *   stats snap
 *   stats clear
 *       read is a drain, then snap. snap is a STAT_SNAP write and reads of
 *       the statistics registers, whose expected values are the counts of the
 *       read status words taken when the snapshot was marked. clear is a
 *       CTRL.STAT_CLEAR write, which clears the counts when it is marked.
 *   wait played
 *   wait status
 *   wait cycles=N
 *       Actions that hold the next one until the model has played the last
 *       command fed, until every status word of the commands fed so far has
 *       been taken, or for N clk cycles.
 *   abort
 *       A wait until the last command fed has been played, then an APB write
 *       of CTRL.ABORT.
 *   reg ADDRESS=VALUE
 *       An APB write. The model follows TA_THR, TA_GUARD, SM_CFG, SM_WIN,
 *       LOOP_GAIN, LMS_GAIN, SKEW, DEC_CFG, FE_CFG, the servo registers
 *       SV_SAM to SV_BURST and SV_RRO to SV_RMARK, NP_IDX and NP_DATA (an NP_DATA write sets the
 *       soft-detector entry NP_IDX). The servo registers and the
 *       soft-detector table start at their reset values, and every other
 *       register the script does not write is taken as 0.
 *   channel [snr=DB] [snr2=DB] [density=D] [jitter=J] [offset=F] [skew=K]
 *        [amp=V] [dc=V] [asym=A] [precomp=P] [lead=N] [lag=N] [gap=N]
 *        [wedge=N] [wedges=K] [idle=N] [seed=S] [data=S]
 *        [media=perp|long] [preamble=pattern|fundamental] [noise=on|off]
 *       Channel of the commands that follow. SNR is 20 log10 of the isolated
 *       transition's peak over the rms noise in half the bit rate (each
 *       sample gets that variance divided by the ratio). jitter and offset
 *       take a fraction or a percentage ("2%"); skew, lead, lag, gap, wedge,
 *       idle and precomp are in bit periods. A read or write has a wedge
 *       window between the parts of a split sector and, with wedges=K,
 *       after every K-th sector; a window is stretched to hold a servo
 *       wedge while the script has one to play. perp gives arctangent
 *       transitions whose slope is a Lorentzian of PW50 = density, long gives
 *       Lorentzian pulses. preamble=fundamental plays every preamble as its
 *       fundamental alone, at the amplitude of the pattern, with the jitter
 *       of its transitions kept. Defaults: density 2.0, snr 24, jitter 2%,
 *       offset 0, skew 0.25, amp 1.0 V on an 8-bit ADC of +-2.0 V, lead 32,
 *       lag 8, gap 96, wedge 1200, idle 256, media perp, preamble pattern.
 *       The noise generator is seeded when the line is fed, so where every
 *       line is fed before the run, the last seed given holds for the whole
 *       run.
 *   asperity sector=K start=N len=N [amp=V] [frag=0|1]
 *   gate drop sector=K at=N [frag=0|1] [next=C]
 *       Impairments of the next read or write command's sector K, in bits
 *       from the fragment's first preamble bit (amp 6.0 V by default).
 *       With next, the rest of the command's track moves up so that the
 *       gate of the fragment after the dropped one rises C steps after the
 *       first step in which the dropped gate is low. The dropped frame is
 *       recorded up to its fall, and a wedge that would follow it is left
 *       out.
 *   burst sector=K start=N len=N snr=DB [frag=0|1]
 *       Noise added over a span of the next read command's sector K, in bits
 *       from the fragment's first preamble bit, so that the total noise there
 *       is that of the given SNR. It does nothing with noise=off. A burst of
 *       a few thousand bits at 6 to 10 dB below the channel makes a sector
 *       need its full global-iteration budget or fail.
 *   overrun sector=K
 *       Sector K of the next read command finds no free slot at its capture
 *       start, because the testbench holds m_stat. It passes the read chain
 *       up to the sector buffer and is expected to report failed with the
 *       overrun flag, no iteration, unsat 0 and zero data beats. A sector
 *       that only the run decides to be overrun or displaced is marked with
 *       kkp_model_overrun instead.
 *   late sector=K lead=N [fault=0|1]
 *       The first write-data beat of the next write command's sector K is
 *       held until the gate of the sector's first fragment is N steps away
 *       (the beat is then taken N cycles before the gate is first sampled
 *       high, or -N cycles after it when N is negative). With fault=1, the
 *       default, the sector is expected to end with a write fault: its
 *       status has write_fault and its NRZ words may stop at any point. A
 *       "gate drop" line applies to a write as well, and a drop within the
 *       fragment also gives a write fault.
 *   precomp table=c0,c1,c2,c3
 *       Precompensation code of a transition, indexed by 2 * (transition on
 *       the bit before) + (transition on the bit after); default 0,0,1,2.
 *       Also an APB write of PCOMP with the same table.
 *   avg clear
 *       An APB write of CTRL with AVG_CLR (bit 3) set. A "reg 0x008=V" line
 *       with bit 3 of V set is a clear as well.
 *   avg stat
 *       APB reads of AVG_STAT and AVG_LBA. Their expected values are the
 *       store as the model holds it when each read is taken with
 *       kkp_model_next, after the testbench's soft-averaging reports so far.
 *       Give them after "wait status" unless the case reports every event
 *       in time.
 */
#ifndef KKP_MODEL_H
#define KKP_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* ---------------------------------------------------------------------------
 * Model life
 * ------------------------------------------------------------------------- */

/* New model for a build: readers 1 or 2, lanes 4 or 8, slots 2 or 4. Returns
 * NULL for another build or when the LDPC code table fails its checks. */
void *kkp_model_new(int readers, int lanes, int slots);
void kkp_model_free(void *model);

/* Feed one script line. Returns 0 when the line was taken, -1 when it was
 * rejected (kkp_model_error then holds the reason). Blank lines and lines
 * starting with '#' are taken and ignored. */
int kkp_model_line(void *model, const char *line);

/* Feed every line of a file. Returns the number of rejected lines, or -1 when
 * the file cannot be read. */
int kkp_model_file(void *model, const char *path);

/* Reason for the last rejected line ("" when none). */
const char *kkp_model_error(void *model);

/* ---------------------------------------------------------------------------
 * Register and command actions, in script order
 * ------------------------------------------------------------------------- */

#define KKP_ACT_APB_WRITE 1 /* a = byte address, b = data                    */
#define KKP_ACT_APB_READ  2 /* a = byte address, b = expected data            */
#define KKP_ACT_APB_PEEK  3 /* a = byte address, value not predicted          */
#define KKP_ACT_CMD       4 /* a = command word for s_cmd, b = command index  */
#define KKP_ACT_DRAIN     5 /* wait until every earlier status word was taken */
#define KKP_ACT_WAIT_PLAYED 6 /* wait until the model has played command a   */
#define KKP_ACT_WAIT_CYCLES 7 /* wait a clk cycles                           */
#define KKP_ACT_STAT_SNAP   8 /* APB write a = b, a statistics snapshot      */
#define KKP_ACT_STAT_CLEAR  9 /* APB write a = b, a statistics clear         */

/* Take the next action. Returns 1 with kind, a and b set, or 0 when there is
 * none. The testbench performs actions strictly in order: an APB access
 * completes before the next action starts, and an action is taken only when
 * the one before it is done. Command index b counts the read, write and
 * servo commands of the script from 0. A "stats read" line gives a drain, a
 * STAT_SNAP write and reads of STAT_OK, STAT_FAIL, STAT_SNR and the 16
 * histogram words, whose expected values are the counts of the read status
 * words taken with kkp_model_exp_stat when the snapshot was marked
 * (kkp_model_stat_mark). STAT_SNR comes as a peek when a counted sector's
 * error power is not known. */
int kkp_model_next(void *model, int *kind, long long *a, long long *b);

/* Mark the point in the status stream at which a KKP_ACT_STAT_SNAP or
 * KKP_ACT_STAT_CLEAR action takes effect in the block. The testbench holds
 * m_stat while it makes the APB write, and calls this once every status word
 * that passed before the hold has been taken with kkp_model_exp_stat.
 * kkp_model_next marks each of them once when it hands it out, which is
 * right for a caller that has taken every status word by then. */
void kkp_model_stat_mark(void *model, int kind);

/* Take the next write-data beat for s_wdata. Returns 1 with beat and last, or
 * 0 when none is queued. Beats are queued in command order when a write line
 * is fed, 512 per sector, last set on the sector's final beat. */
int kkp_model_wdata(void *model, long long *beat, int *last);

/* 1 when the beat last taken with kkp_model_wdata was held by a late line. */
int kkp_model_wdata_held(void *model);

/* ---------------------------------------------------------------------------
 * Cycle stimulus
 * ------------------------------------------------------------------------- */

#define KKP_GATE_RD    0x1 /* rd_gate                                   */
#define KKP_GATE_WR    0x2 /* wr_gate                                   */
#define KKP_GATE_SERVO 0x4 /* servo_gate                                */
#define KKP_GATE_NRZ   0x8 /* serializer ready (m_nrz_ready), a hint    */

/* Advance one clk cycle. accepted is the number of script commands whose
 * every word s_cmd has accepted so far. A command's first gate is never
 * played before the command was accepted. adc receives READERS*LANES samples
 * of 8 bits packed as on adc_smp (4 words for the large build). gates gets
 * the KKP_GATE_* levels of the cycle. Returns 1 while the time line still
 * holds fragments, 0 once every gate of the script has fallen. Keep calling it
 * once per cycle after that: the model's read chain drains on these idle
 * cycles (about 250 of them) before the last read sector's result is known. */
int kkp_model_step(void *model, int accepted, unsigned int *adc, int *gates);

/* Cycles stepped so far. */
long long kkp_model_cycle(void *model);

/* True down-track position of sample lane of the last stepped cycle, in bit
 * periods from the nominal start of the current fragment's first preamble
 * bit (transition of bit n at position n). Reader 1 includes its skew. Returns
 * -1.0e9 when no fragment is being played. */
double kkp_model_true_pos(void *model, int reader, int lane);

/* ---------------------------------------------------------------------------
 * Expected results
 * ------------------------------------------------------------------------- */

/* Next expected m_stat word, in order, with a mask of the bits the model
 * predicts. Returns 1 when the next word is known, 0 when it is not known
 * yet. A write sector's word is known when its line is fed. A legal read
 * sector's word becomes known once the model's own read chain has passed the
 * sector's last fragment through its decoder and detector passes, so
 * it depends on the samples stepped so far, on the register writes of the
 * script and on the clock alignment given under kkp_model_exp_stream. The
 * word is that of the unforced run (see kkp_model_exp_choose). Only the
 * sectors that the script marks with an overrun line, or that are given to
 * kkp_model_overrun, are overrun. */
int kkp_model_exp_stat(void *model, long long *word, long long *mask);

/* Next expected m_rdata beat and tlast, known as the sector's status word
 * is. known is 0 when the model does not predict the beat's data (tlast is
 * still predicted). Returns 1 or 0 as above. */
int kkp_model_exp_rdata(void *model, long long *beat, int *last, int *known);

/* Global iterations of the read sector at the head of the status queue.
 * Its status word and beats are those of the unforced run (the converged
 * pass, or the budget) until kkp_model_exp_choose picks the count that the
 * block reported. Returns 1 when the head word is known, with sector (the
 * capture sector, -1 for a sector the model never decodes), the zone budget
 * and passes, the count of the unforced run (0 when no pass can run). */
int kkp_model_exp_read_info(void *model, long long *sector, int *budget, int *passes);

/* Make the head status word and its 512 beats those of the result after
 * count global iterations, with the forced flag set when forced is 1. Count
 * 0 gives zero beats. Returns 1 when done, 0 when the head is not known yet,
 * -1 when the sector cannot end with that count (beyond the unforced run, or
 * a sector without a decoder pass given a count or the forced flag). Call it
 * before the head's beats are taken with kkp_model_exp_rdata. */
int kkp_model_exp_choose(void *model, int count, int forced);

/* Capture sector n had no free slot at its capture start, or gave its slot to
 * a later sector (Kokopu-RDC Interface Specification, section "Status order"),
 * as the testbench's own slot account decides. Its status word becomes that of
 * an overrun sector (overrun flag, no iteration, unsat 0, m_stat_tuser 0) and
 * its 512 beats zero. The capture and detector passes stay as predicted, so an
 * iterative pass that the block began before the reclaim still matches. Call
 * it before the sector's status word or any of its beats is taken. Returns 1,
 * or -1 for a sector that does not exist, a keep or avg sector, or one whose
 * status word or beats were taken. */
int kkp_model_overrun(void *model, long long sector);

/* Iterative soft-detector passes of capture sector n (numbered from 0 over
 * the legal read sectors in command order): passes is the number of
 * detector passes in the unforced run, frags the sector's fragments.
 * Returns 1 when known, 0 while the sector is not captured, -1 for a sector
 * that does not exist. */
int kkp_model_it_info(void *model, long long sector, int *passes, int *frags);

/* LLRs of detector pass p (1 .. passes; pass p follows decoder pass p) of a
 * fragment, bauds start to start + 7 packed 6 bits each from bit 0 of rec
 * (2 words), zero past the end. Returns the fragment's length in bauds, or
 * -1 when there is no such pass. Pass passes + 1 also exists when the
 * unforced run converged below its budget: the detector pass on that
 * decoder pass's extrinsics, which the block may begin and must abort. */
int kkp_model_it_llr(void *model, long long sector, int pass, int frag, int start,
                     unsigned int *rec);

/* Input of detector pass p of a fragment, as the sector buffer presents it to
 * the iterative instance: bauds start to start + 7, one 16-bit lane each
 * from bit 0 of rec (4 words), with the sample in bits 7:0, the erasure flag
 * in bit 8 and the prior in bits 14:9, zero past the end. Returns the
 * fragment's stored length in bauds, or -1 as kkp_model_it_llr. */
int kkp_model_it_in(void *model, long long sector, int pass, int frag, int start,
                    unsigned int *rec);

/* Target word of a captured sector's detector passes (g0 in bits 7:0), or -1
 * while the sector is not captured. */
int kkp_model_it_tgt(void *model, long long sector);

/* Next expected m_nrz word: data (8 bits, bit 0 first on the medium) and
 * pcomp (16 bits, bit 0's code in [1:0]). Returns 1 or 0 as above. */
int kkp_model_exp_nrz(void *model, int *data, int *pcomp);

/* Write fragment of the next expected m_nrz word, counting the write
 * fragments of the script from 0 (those of illegal commands too), and
 * whether that fragment is expected to fault, so that its words may end
 * early. Returns 1, or 0 when no word is queued. */
int kkp_model_exp_nrz_frag(void *model, int *frag, int *cut);

/* An m_nrz word the block drove in write fragment frag. The words of a
 * complete fragment are recorded, and a later read of that fragment is
 * played from them, with their precompensation codes, instead of from the
 * model's own write path. */
void kkp_model_nrz_seen(void *model, int frag, int data, int pcomp);

/* Commands whose time line the model has played to the end. */
long long kkp_model_played(void *model);

/* Read fragments played so far from recorded NRZ. */
long long kkp_model_medium_reads(void *model);

/* Next expected m_servo word with a mask of the bits the model predicts.
 * Returns 1 or 0 as above. A wedge gives its PES word and, when its latched
 * SV_RRO.ENABLE is set, its RRO word next. */
int kkp_model_exp_servo(void *model, long long *word, long long *mask);

/* As kkp_model_exp_servo, from the same queue, with the word's expected
 * m_servo_tlast. */
int kkp_model_exp_servo_last(void *model, long long *word, long long *mask, int *last);

/* Truth and timing of the servo wedges, in the order they were played.
 * found is 1 when the predicted word has the mark, named_cycle is the model
 * cycle whose samples hold the last sample of burst D (mark found) or
 * sample WE (mark missing), and due_cycle the cycle the result word is due
 * on m_servo when no earlier word waits there. wedge, track and pos are the
 * command's wedge number, the recorded track ID and the off-track position.
 * Returns 1 with a wedge, 0 when none is queued. */
int kkp_model_servo_wedge(void *model, int *found, long long *named_cycle, long long *due_cycle,
                          int *wedge, int *track, double *pos);

/* Outcome of an RRO word */
#define KKP_RRO_DECODED 0 /* RRO mark found and both values decided        */
#define KKP_RRO_NO_MARK 1 /* no RRO crossing in the RRO window             */
#define KKP_RRO_GATE    2 /* servo_gate low before the RRO field's end     */
#define KKP_RRO_MISSING 3 /* servo mark missing                            */

/* What the wedge has recorded after burst D */
#define KKP_RRO_REC_FIELDS 0x1 /* pad, RRO mark and both values             */
#define KKP_RRO_REC_ERASED 0x2 /* RRO mark left erased                      */
#define KKP_RRO_REC_PAR_RD 0x4 /* read value with the wrong parity bit      */
#define KKP_RRO_REC_PAR_WR 0x8 /* write value with the wrong parity bit     */

/* Truth and timing of the RRO words, in the order they were played, one for
 * each wedge whose latched SV_RRO.ENABLE is set. outcome is a KKP_RRO_*
 * value. named_cycle is the model cycle whose samples hold sample
 * q + 32 (B + 1) (decoded) or p + RE (no crossing), the first cycle after
 * the wedge's start with servo_gate low (gate), or sample WE (servo mark
 * missing). due_cycle is the cycle the RRO word is due on m_servo when its
 * PES word was taken in the cycle it was offered. recorded holds the
 * KKP_RRO_REC_* flags of the wedge, and rro_read and rro_write the values
 * recorded, sign-extended from B bits, which a clean read returns. Returns
 * 1 with a word, 0 when none is queued. */
int kkp_model_servo_rro(void *model, int *outcome, long long *named_cycle, long long *due_cycle,
                        int *wedge, int *recorded, int *rro_read, int *rro_write);

/* Unit-boundary streams (KKP_STREAM_*). Records are queued only for the
 * streams whose bit is set in the mask given to kkp_model_watch (every
 * predicted stream after kkp_model_new), from the next step on. */
#define KKP_STREAM_FE  0
#define KKP_STREAM_BD  1
#define KKP_STREAM_EQ  2
#define KKP_STREAM_LD  3
#define KKP_STREAM_PK  4
#define KKP_STREAM_SM  5
#define KKP_STREAM_SD  6
void kkp_model_watch(void *model, int streams);

/* Next expected record of a stream, packed into rec (64 words, 2,048 bits)
 * from bit 0 up, with the fields below in this order. A per-lane field takes
 * LANES lanes, lane 0 first, and a per-reader field READERS copies of that,
 * reader 0 first. Lanes at and above the count are zero in the record, so a
 * monitor zeroes them too before it compares.
 *
 *   FE  fe_vld 1, fe_smp 10 per lane per reader, fe_era 1 per lane per
 *       reader, fe_sof 1, fe_sof_cmd 1, fe_eof 1. A record for every cycle
 *       from fe_sof to fe_eof inclusive.
 *   BD  bd_cnt 4, bd_smp 10 per lane per reader, bd_era 1 per lane, bd_sof,
 *       bd_sof_cmd, bd_eof. A record for every cycle with bd_cnt above 0 or
 *       a marker.
 *   EQ  eq_cnt 4, eq_smp 8 per lane, eq_era 1 per lane, eq_sof, eq_sof_cmd,
 *       eq_eof, eq_tgt 24. Records as for BD.
 *   LD  ld_cnt 4, ld_smp 8 per lane, ld_dec 1 per lane, ld_ideal 8 per lane,
 *       ld_yg 48 per lane, ld_era 1 per lane, ld_sof, ld_sof_cmd, ld_eof.
 *       Records as for BD.
 *   PK  pk_vld 1, pk_cnt 4, pk_smp 8 per lane, pk_dec 1 per lane, pk_era 1
 *       per lane, pk_sof, pk_sof_cmd, pk_eof. A record for every cycle with
 *       pk_vld.
 *   SM  sm_pre, sm_track, sm_align, sm_align_idx 16, sm_align_rec, sm_fail.
 *       A record for every cycle with a pulse.
 *   SD  sd_vld 1, sd_cnt 4, sd_llr 6 per lane, sd_sof, sd_eof, streaming
 *       instance only. A record for every cycle with sd_vld.
 *
 * Returns 1 with a record, 0 when none is queued, -1 for a stream number the
 * model does not know. The stream predictions hold only
 * when kkp_model_step is called once per clk cycle from the first cycle after
 * rst_n is released. */
int kkp_model_exp_stream(void *model, int stream, unsigned int *rec);

/* ---------------------------------------------------------------------------
 * Soft averaging
 * ---------------------------------------------------------------------------
 *
 * Sectors are capture sectors as for kkp_model_it_info. A keep or avg read
 * has count 1, so each such sector is one command. The store moves in the
 * model only at the events below, which the block's schedule decides and the
 * testbench reports in the order the block shows them. Write sectors of legal
 * writes empty the store by the specification's order rules, which fix them
 * against every report, so they need none. Every report returns -1 with
 * kkp_model_error set when it breaks a rule of the specification that the
 * model can check, and the testbench must fail the test then.
 *
 * A keep sector's status word, beats and detector passes are known as for any
 * read. An avg sector that can run a pass is decoded only at its
 * kkp_model_avg_start, on the store as it then stands, so its status word and
 * beats stay unknown until then (kkp_model_exp_stat returns 0).
 */

/* m_stat_tuser fields */
#define KKP_AVG_READS   0x0F /* reads combined, 0 when no decoder pass ran  */
#define KKP_AVG_USED    0x10 /* the loads combined the store                */
#define KKP_AVG_UPDATED 0x20 /* a sweep added this keep sector's read       */
#define KKP_AVG_FULL    0x40 /* store held 8 reads of the LBA, unchanged    */
#define KKP_AVG_BUSY    0x80 /* not kept, the staging region was held        */

/* Words of a store column (row r at [9r +: 9]) and of an LLR column (row r
 * at [6r +: 6]), both two's complement, as bit vectors of 3,456 and 2,304
 * bits. */
#define KKP_STORE_WORDS 108
#define KKP_COL_WORDS   72

/* Fields of capture sector n: keep and avg bits, the full 48-bit LBA.
 * Returns 1, or -1 for a number beyond the capture sectors fed (the sectors
 * of illegal and aborted reads have no capture number). */
int kkp_model_avg_info(void *model, long long sector, int *keep, int *avg, long long *lba);

/* Report: keep sector n got a buffer slot at its capture start and took the
 * staging region (kept 1), or found it held by an older keep sector that had
 * not ended its store step (kept 0, busy). Needed for every keep sector with
 * a slot before its store step; an overrun keep sector has no slot and no
 * report. Errors: kept 1 while the previous owner is not final, kept 0 with
 * no older owner, a sector that is not keep, a second report. */
int kkp_model_avg_kept(void *model, long long sector, int kept);

/* Report: the block made keep or avg sector n final after count global
 * iterations, with the forced flag as given (the meaning of
 * kkp_model_exp_choose). Call it when the sector becomes final in the block,
 * before any later report, because the store step and the clear hold depend
 * on it. A sector without a pass by nature (sync failure, overrun) needs no
 * report. kkp_model_exp_choose of the sector later must give the same count
 * and flag, or returns -1; called without this report it makes it. Returns
 * 1, 0 while the model has not captured the sector, -1 on an error (count
 * beyond the sector's run, an avg sector with a count above 0 that was never
 * started, a second report that differs). */
int kkp_model_avg_final(void *model, long long sector, int count, int forced);

/* Report: avg sector n started its first decoder pass (dj_start), n = -1
 * naming the oldest avg sector not yet started or final. The model makes
 * every older store step and write empty, takes used, reads and shift from
 * the store as it stands and runs the sector's global iterations on it.
 * Returns 1, or 0 while the model has not captured the sector (report it
 * again on a later cycle). Errors: an older keep sector's step cannot be
 * made yet (its final, its kept report or its sweep report is missing), an
 * older write empty is held, the sector is not avg, or it was started or
 * made final before. Within one cycle, report finals before starts. An avg
 * sector that lost sync or overran runs no pass and has no start, and
 * kkp_model_avg_sector gives 1 for it once it is captured. */
int kkp_model_avg_start(void *model, long long sector);

/* Report: the store began a step with sw_start and sw_lba = lba. Returns 1
 * when the model's next store step sweeps the staged read into the store
 * (updated), 2 when the store held 8 reads of that LBA and stays unchanged
 * (full), -1 when the next step in command order is not the step of a failed
 * owner with an aligned fragment of that LBA. After a return of 1 the
 * store's columns, count and LBA below are those that the sweep writes. */
int kkp_model_avg_sweep(void *model, long long lba);

/* Report: a firmware clear took effect (the count became 0 by AVG_CLR).
 * writes is the number of CTRL writes with AVG_CLR that had completed on the
 * APB by then, counted from kkp_model_new, so that merged clears are
 * applied once. Errors: no clear outstanding, writes beyond those handed out,
 * or an avg sector that combined the store has started and is not yet
 * reported final (the clear must be held). */
int kkp_model_avg_clear(void *model, int writes);

/* Store as the reports so far leave it: reads in the store (c), its 48-bit
 * LBA, and 1 in pending while a clear write handed out by kkp_model_next
 * has not been reported applied. Returns 1. */
int kkp_model_avg_state(void *model, int *reads, long long *lba, int *pending);

/* Column k (0 to 95) of the store sums as the reports so far leave it.
 * Returns 1, or -1 for a column out of range. */
int kkp_model_avg_store_col(void *model, int column, unsigned int *data);

/* Averaging of capture sector n as its slot's descriptor holds it: used,
 * reads combined (0 when no decoder pass ran, as in tuser) and the shift s
 * of its loads and write-outs (dj_shift). Returns 1 when known, 0 while an
 * avg sector waits for its start or a sector for its final count, -1 for a
 * sector that does not exist. */
int kkp_model_avg_sector(void *model, long long sector, int *used, int *reads, int *shift);

/* Status word of capture sector n after count global iterations (forced
 * flag clear), and the passes of its unforced run, so that the testbench can
 * check the outcome the block reports at a sector's final. Returns 1 when the
 * sector is decoded, 0 while it is not, -1 for a count beyond its run or a
 * sector that does not exist. */
int kkp_model_avg_result(void *model, long long sector, int count, long long *word, int *passes);

/* Columns of decoder pass p (1 to passes of the unforced run) of capture
 * sector n, for any decoded read sector:
 *   load  the column returned for a load at the start of the pass (dl_own
 *         low): the combination for an avg sector that uses the store, the
 *         slot's channel LLRs otherwise.
 *   chan  the slot's own channel LLRs during the pass (dl_own high, zero in
 *         an unwritten column): the streaming detector's for pass 1, those of
 *         detector pass p - 1 after.
 *   ext   the extrinsic write-out of the pass, sat6((APP << s) - chan). It
 *         exists for a pass below the budget that did not stop early (a
 *         pass that converges on its final decisions also writes it out).
 * Returns 1 with data, 0 while the sector is not decoded, -1 when there is
 * no such pass or write-out. */
int kkp_model_avg_load(void *model, long long sector, int pass, int column, unsigned int *data);
int kkp_model_avg_chan(void *model, long long sector, int pass, int column, unsigned int *data);
int kkp_model_avg_ext(void *model, long long sector, int pass, int column, unsigned int *data);

/* m_stat_tuser expected with the status word at the head of the status
 * queue (the next kkp_model_exp_stat word): 0 for write sectors and for reads
 * with neither keep nor avg. Call it before kkp_model_exp_stat takes the
 * word, and after kkp_model_exp_choose. Returns 1 with tuser, 0 while the
 * head word, its final count or its store step is not known yet, -1 when a
 * keep sector's kept report is missing. */
int kkp_model_exp_tuser(void *model, int *tuser);

#ifdef __cplusplus
}
#endif

#endif
