/* ============================================================================
 * kkp_model.c : script interpreter, time line and testbench interface
 * ============================================================================ */
#include <ctype.h>
#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "kkp_mdl.h"
#include "kkp_mdl_medium.h"
#include "kkp_mdl_iter.h"
#include "kkp_mdl_read.h"
#include "kkp_mdl_servo.h"
#include "kkp_model.h"


/* soft-detector table after reset (Numerics: Soft Detector, section Table) */
static const uint32_t np_reset[9] = {
    0x19F00Au, 0x01EA02u, 0x01ED00u, 0x07E7FEu, 0x0BE7FFu,
    0x00ECFFu, 0x00EA01u, 0x15EF08u, 0x000070u,
};
/* ---------------------------------------------------------------------------
 * Register map
 * ------------------------------------------------------------------------- */
#define REG_SNR_THR   0x028
#define REG_TA_THR    0x040
#define REG_TA_GUARD  0x044
#define REG_SM_CFG    0x048
#define REG_SM_WIN    0x04C
#define REG_LOOP_GAIN 0x050
#define REG_LMS_GAIN  0x054
#define REG_SKEW      0x058
#define REG_DEC_CFG   0x05C
#define REG_FE_CFG    0x060
#define REG_PCOMP     0x064
#define REG_NP_IDX    0x068
#define REG_NP_DATA   0x06C
#define REG_ZONE_CMD  0x080
#define REG_ZONE_W0   0x0A0
#define REG_STAT_SNAP 0x0C0
#define REG_STAT_OK   0x0C4
#define REG_STAT_FAIL 0x0C8
#define REG_STAT_SNR  0x0CC
#define REG_STAT_HIST 0x0D0

#define ZONES         64
#define MAX_LANES     8
#define MAX_READERS   2
#define STREAMS       7
#define REC_WORDS     20

#define ACT_STAT_OK   100 /* turned into an APB read when taken */
#define ACT_STAT_FAIL 101
#define ACT_STAT_HIST 102
#define ACT_STAT_SNR  103
#define ACT_AVG_STAT  104
#define ACT_AVG_LBA   105
#define REG_AVG_STAT  0x030
#define REG_AVG_LBA   0x034
#define CTRL_AVG_CLR  0x8
#define REG_CTRL      0x008

#define IMPAIR_BURST  3
#define IMPAIR_OVERRUN 4

#define MASK_ALL    (-1ll)
#define MASK_ID     ((0xFll << 60) | 0xFFFFFFFFll)
#define MASK_FLAG(f) (1ll << (48 + (f)))

#define CMD_READ      1
#define CMD_WRITE     2
#define CMD_SERVO     3

#define ITEM_READ     1
#define ITEM_WRITE    2

/* ---------------------------------------------------------------------------
 * Growable queues
 * ------------------------------------------------------------------------- */
typedef struct {
    void  *data;
    size_t size;
    size_t head;
    size_t tail;
    size_t cap;
    size_t popped;
} queue_t;

static void queue_init(queue_t *q, size_t size)
{
    memset(q, 0, sizeof *q);
    q->size = size;
}

static void queue_push(queue_t *q, const void *item)
{
    if (q->tail == q->cap) {
        if (q->head > 0) {
            memmove(q->data, (char *)q->data + q->head * q->size, (q->tail - q->head) * q->size);
            q->tail -= q->head;
            q->head = 0;
        }
        if (q->tail == q->cap) {
            q->cap = q->cap ? 2 * q->cap : 256;
            q->data = realloc(q->data, q->cap * q->size);
            if (!q->data) {
                fprintf(stderr, "kkp_model: out of memory\n");
                exit(2);
            }
        }
    }
    memcpy((char *)q->data + q->tail * q->size, item, q->size);
    q->tail++;
}

static int queue_pop(queue_t *q, void *item)
{
    if (q->head == q->tail)
        return 0;
    memcpy(item, (char *)q->data + q->head * q->size, q->size);
    q->head++;
    q->popped++;
    return 1;
}

/* Sequence number the next pushed item will get. */
static size_t queue_seq(const queue_t *q)
{
    return q->popped + (q->tail - q->head);
}

/* Item with sequence number seq, or NULL once it was popped. */
static void *queue_at(queue_t *q, size_t seq)
{
    if (seq < q->popped || seq >= queue_seq(q))
        return NULL;
    return (char *)q->data + (q->head + seq - q->popped) * q->size;
}

/* Drops every item from sequence number seq on. */
static void queue_truncate(queue_t *q, size_t seq)
{
    if (seq >= q->popped && seq < queue_seq(q))
        q->tail = q->head + (seq - q->popped);
}

static const void *queue_head(const queue_t *q)
{
    return q->head == q->tail ? NULL : (const char *)q->data + q->head * q->size;
}

static void queue_free(queue_t *q)
{
    free(q->data);
    memset(q, 0, sizeof *q);
}

/* ---------------------------------------------------------------------------
 * Records
 * ------------------------------------------------------------------------- */
typedef struct {
    int       kind;
    long long a;
    long long b;
} action_t;

typedef struct {
    unsigned int word[REC_WORDS];
} record_t;

typedef struct {
    long long word;
    long long mask;
    int       ready;
    long long last_frag;   /* read sector's last fragment, -1 otherwise */
    long long sector;      /* capture sector of a legal read, -1 otherwise */
    int       last;        /* m_servo_tlast                                */
} expect_t;

typedef struct {
    long long beat;
    int       last;
    int       known;
    int       ready;
    int       held;        /* write beat held until its gate is near */
    int       hold_lead;
    int       hold_cmd;
    int       hold_frag;
} beat_t;

/* A read sector waiting for its fragments to pass the read chain */
typedef struct {
    uint32_t lba;
    int      frags;
    int      complete;
    int      flags;
    int      iters;
    int      budget;
    int      overrun;    /* no slot at its capture start, never decoded */
    int      displaced;  /* reported as an overrun by the testbench's slot account */
    size_t   stat_seq;
    size_t   beat_seq;
    int8_t  *llr;
    long long frag_seq[2];
    it_sector_t *it;

    /* soft averaging */
    int      keep;
    int      avg;
    uint64_t lba48;
    int      aligned;      /* fragments aligned                          */
    int      kept;         /* -1 not reported, 0 busy, 1 staging owner   */
    int      final_known;
    int      final_count;
    int      final_forced;
    int      started;      /* first decoder pass of an avg sector        */
    int      used;
    int      reads;        /* c when the first pass started              */
    int      shift;
    int      step_done;
    int      updated;
    int      full;
    it_sector_t *hold;     /* avg sector waiting for its first pass      */
} cap_sector_t;

/* An event of the store order: a keep or avg sector, or a write sector */
typedef struct {
    int       kind;
    int       command;
    int       sector;      /* within the command                          */
    long long cap;         /* capture sector of a read                    */
    uint64_t  lba;
    int       happened;    /* write gate seen on the time line            */
    int       done;        /* write empty made                            */
} avg_item_t;

typedef struct {
    int      sector;     /* index into the capture sectors, -1 discarded */
    int      bits;       /* n, data bits of the fragment               */
    int      first;      /* p, codeword position of data bit 0         */
    int      outcome;    /* 0 pending, 1 aligned, 2 failed             */
    int      align;
    int      recovered;
    int      placed_last;
    int      sd_done;
    int      done;
    int      mse;
    int      mse_known;
    int      stored;     /* bauds kept for the iterative detector */
    int8_t  *smp;
    uint8_t *era;
    int      tgt[3];
    uint32_t np[9];
} cap_frag_t;

typedef struct {
    int data;
    int pcomp;
    int frag;   /* write fragment of the script, from 0 */
    int cut;    /* the fragment faults, so the word may never come */
} nrz_t;

typedef struct {
    uint32_t word[8];
    double   ratio;
    int      loaded;
} zone_t;

typedef struct {
    int            sector;
    int            frag;
    int            is_drop;    /* 0 asperity, 1 gate drop, 2 late write data, 3 burst,
                                  4 overrun */
    kkp_asperity_t asp;
    double         drop_at;
    int            next;       /* cycles from the fall to the next fragment's gate, 0 none */
    int            lead;
    int            fault;
    double         burst_snr;
} impair_t;

typedef struct {
    int            kind;
    int            index;
    int            zone;
    int            count;
    int            split;
    int            split_sector;
    int            split_bytes;
    uint64_t       lba;
    int            wedge;
    int            illegal;
    double         ratio;
    kkp_chan_cfg_t chan;
    uint64_t       data_seed;
    int            impairs;
    impair_t      *impair;
    rd_cfg_t       regs;
    int            stop;      /* fragments that get a gate, -1 for all */
    int            take;      /* cycles from the command to its first gate, 0 for idle */
    int            keep;
    int            avg;
    size_t         cap_base;  /* first capture sector of a legal read */
    size_t         frag_base; /* first capture fragment of a read */
    size_t         frag_count;
    size_t         stat_base; /* first expected status word */
    size_t         nrz_base;  /* first expected NRZ word of a write */
} command_t;

/* One fragment on the time line, positions in bits from the session origin */
typedef struct {
    double  start;
    int     bits;
    double  gate_on;
    double  gate_off;
    int     write_words;
} frag_t;

typedef struct {
    int            active;
    command_t      copy;
    const command_t *cmd;
    double         pos;
    double         advance;
    double         end;
    int            frags;
    frag_t        *frag;
    int            trans_count;
    kkp_trans_t   *trans;
    int            first[MAX_READERS];
    double         level[MAX_READERS];
    int            asps;
    kkp_asperity_t *asp;
    int            bursts;
    kkp_asperity_t *burst;   /* amplitude holds the added noise sigma */
    int            words_taken;
    int            servo_lead;
} session_t;

struct kkp_model {
    int            readers;
    int            lanes;
    int            slots;
    char           error[256];
    kkp_code_t     code;
    int            code_ok;
    char           code_error[256];

    kkp_chan_cfg_t chan;
    uint64_t       data_seed;
    int            precomp_table[4];
    zone_t         zone[ZONES];
    double         last_ratio;

    int            pending;
    impair_t      *pend;

    int            commands;
    command_t     *command;
    int            played;

    queue_t        actions;
    queue_t        wdata;
    queue_t        stat;
    queue_t        rdata;
    queue_t        nrz;
    queue_t        servo;
    queue_t        servo_info;
    queue_t        servo_rro;
    kkp_sv_t      *sv;

    session_t      session;
    rd_chain_t    *rd;
    rd_cfg_t       regs;
    uint32_t       np_idx;
    uint32_t       zone_port[8];
    long long      stat_ok;
    long long      stat_fail;
    long long      stat_hist[16];
    int            snr_latest;
    int            snr_lowest;
    int            snr_unknown;
    size_t         mse_frag;
    rd_cfg_t       active_regs;
    int            gate_before;
    int            frag_before;
    int            watch;
    queue_t        stream[STREAMS];
    queue_t        cap_sector;
    queue_t        cap_frag;
    size_t         sm_frag;
    size_t         sd_frag;
    long long      sd_baud;
    size_t         pk_frag;
    long long      pk_baud;
    int            pk_open;
    int            sd_active;
    uint32_t       dec_cfg;
    uint32_t       snr_thr;
    kkp_rng_t      rng;
    long long      cycle;
    double         true_pos[MAX_READERS][MAX_LANES];
    int            wr_frags;
    long long      snap_ok;
    long long      snap_fail;
    long long      snap_hist[16];
    int            snap_snr_latest;
    int            snap_snr_lowest;
    int            snap_snr_unknown;
    kkp_medium_t  *medium;
    long long      medium_reads;
    int            wdata_held;

    int16_t        store_sum[KKP_CW_BITS];
    uint64_t       store_lba;
    int            store_reads;
    int            clr_handed;
    int            clr_applied;
    int            items;
    avg_item_t    *item;
    int            mark_command;
    int            mark_frag;
};

typedef struct kkp_model model_t;

static void avg_progress(model_t *m);
static void avg_mark_write(model_t *m, int command, int frag);

static int fail(model_t *m, const char *fmt, ...)
{
    va_list args;

    va_start(args, fmt);
    vsnprintf(m->error, sizeof m->error, fmt, args);
    va_end(args);
    return -1;
}

/* ---------------------------------------------------------------------------
 * Model life
 * ------------------------------------------------------------------------- */
void *kkp_model_new(int readers, int lanes, int slots)
{
    model_t *m;
    int k;

    if (!((readers == 1 && lanes == 4 && slots == 2) ||
          (readers == 2 && lanes == 8 && slots == 4)))
        return NULL;
    m = (model_t *)calloc(1, sizeof *m);
    if (!m)
        return NULL;
    m->readers = readers;
    m->lanes = lanes;
    m->slots = slots;
    m->code_ok = kkp_code_load(&m->code, m->code_error, sizeof m->code_error) == 0;
    kkp_chan_defaults(&m->chan);
    kkp_rng_seed(&m->rng, m->chan.seed);
    m->data_seed = 0x4B4F4B4F50550001ull;
    m->precomp_table[0] = 0;
    m->precomp_table[1] = 0;
    m->precomp_table[2] = 1;
    m->precomp_table[3] = 2;
    m->last_ratio = 0.9375;
    queue_init(&m->actions, sizeof(action_t));
    queue_init(&m->wdata, sizeof(beat_t));
    queue_init(&m->stat, sizeof(expect_t));
    queue_init(&m->rdata, sizeof(beat_t));
    queue_init(&m->nrz, sizeof(nrz_t));
    queue_init(&m->servo, sizeof(expect_t));
    queue_init(&m->servo_info, sizeof(kkp_sv_result_t));
    queue_init(&m->servo_rro, sizeof(kkp_sv_result_t));
    m->sv = kkp_sv_new(readers, lanes);
    for (k = 0; k < STREAMS; k++)
        queue_init(&m->stream[k], sizeof(record_t));
    m->rd = rd_new(readers, lanes);
    queue_init(&m->cap_sector, sizeof(cap_sector_t));
    queue_init(&m->cap_frag, sizeof(cap_frag_t));
    m->watch = (1 << (KKP_STREAM_SD + 1)) - 1;
    for (k = 0; k < 9; k++)
        m->regs.np[k] = np_reset[k];
    m->snr_lowest = 0x7FFF;
    m->snap_snr_lowest = 0x7FFF;
    m->medium = kkp_medium_new();

    /* register reset values of the Interface Specification */
    m->regs.ta_thr = 0x000002BCu;
    m->regs.ta_guard = 0x00001020u;
    m->regs.sm_cfg = 0x00002002u;
    m->regs.sm_win = 0x0A028096u;
    m->regs.loop_gain = 0xF0069944u;
    m->regs.fe_cfg = 0x00300000u;
    m->dec_cfg = 4u;

    /* zone port after reset: step 8,388,608, budget 1 */
    m->zone_port[0] = 8388608u | (1u << 24);
    memcpy(m->active_regs.zone, m->zone_port, sizeof m->zone_port);
    m->mark_command = -1;
    return m;
}

static void session_clear(session_t *s)
{
    free(s->frag);
    free(s->trans);
    free(s->asp);
    free(s->burst);
    memset(s, 0, sizeof *s);
}

void kkp_model_free(void *model)
{
    model_t *m = (model_t *)model;
    int k;

    if (!m)
        return;
    session_clear(&m->session);
    for (k = 0; k < m->commands; k++)
        free(m->command[k].impair);
    free(m->command);
    free(m->pend);
    queue_free(&m->actions);
    queue_free(&m->wdata);
    queue_free(&m->stat);
    queue_free(&m->rdata);
    queue_free(&m->nrz);
    queue_free(&m->servo);
    queue_free(&m->servo_info);
    queue_free(&m->servo_rro);
    kkp_sv_free(m->sv);
    for (k = 0; k < STREAMS; k++)
        queue_free(&m->stream[k]);
    for (k = 0; (size_t)k < m->cap_sector.tail; k++) {
        cap_sector_t *cs = &((cap_sector_t *)m->cap_sector.data)[k];

        free(cs->llr);
        if (cs->it) {
            it_sector_free(cs->it);
            free(cs->it);
        }
        if (cs->hold) {
            it_sector_free(cs->hold);
            free(cs->hold);
        }
    }
    for (k = 0; (size_t)k < m->cap_frag.tail; k++) {
        free(((cap_frag_t *)m->cap_frag.data)[k].smp);
        free(((cap_frag_t *)m->cap_frag.data)[k].era);
    }
    queue_free(&m->cap_sector);
    queue_free(&m->cap_frag);
    free(m->item);
    rd_free(m->rd);
    kkp_medium_free(m->medium);
    free(m);
}

const char *kkp_model_error(void *model)
{
    return ((model_t *)model)->error;
}

/* ---------------------------------------------------------------------------
 * Tokens
 * ------------------------------------------------------------------------- */
#define MAX_TOKENS 24

typedef struct {
    int   count;
    char *key[MAX_TOKENS];
    char *value[MAX_TOKENS];
    int   used[MAX_TOKENS];
} tokens_t;

static int tokenize(char *text, tokens_t *t)
{
    char *cursor = text;

    t->count = 0;
    for (;;) {
        char *equal;

        while (*cursor && isspace((unsigned char)*cursor))
            cursor++;
        if (!*cursor || *cursor == '#')
            break;
        if (t->count == MAX_TOKENS)
            return -1;
        t->key[t->count] = cursor;
        while (*cursor && !isspace((unsigned char)*cursor))
            cursor++;
        if (*cursor)
            *cursor++ = '\0';
        equal = strchr(t->key[t->count], '=');
        if (equal) {
            *equal = '\0';
            t->value[t->count] = equal + 1;
        } else {
            t->value[t->count] = NULL;
        }
        t->used[t->count] = 0;
        t->count++;
    }
    return 0;
}

static const char *find(tokens_t *t, const char *key)
{
    int k;

    for (k = 1; k < t->count; k++) {
        if (t->value[k] && strcmp(t->key[k], key) == 0) {
            t->used[k] = 1;
            return t->value[k];
        }
    }
    return NULL;
}

static int leftover(model_t *m, tokens_t *t, int from)
{
    int k;

    for (k = from; k < t->count; k++)
        if (!t->used[k])
            return fail(m, "unknown field '%s'", t->key[k]);
    return 0;
}

static int parse_int(model_t *m, const char *text, long long low, long long high,
                     long long *out)
{
    char *end;
    long long value;

    if (!text || !*text)
        return fail(m, "missing number");
    value = strtoll(text, &end, 0);
    if (*end)
        return fail(m, "'%s' is not an integer", text);
    if (value < low || value > high)
        return fail(m, "%s is outside %lld to %lld", text, low, high);
    *out = value;
    return 0;
}

/* Real number; a trailing '%' divides by 100. */
static int parse_real(model_t *m, const char *text, double *out)
{
    char *end;
    double value;

    if (!text || !*text)
        return fail(m, "missing number");
    value = strtod(text, &end);
    if (*end == '%') {
        value /= 100.0;
        end++;
    }
    if (*end || value != value)
        return fail(m, "'%s' is not a number", text);
    *out = value;
    return 0;
}

static int parse_list(model_t *m, const char *text, double *out, int count)
{
    char buffer[256];
    char *item;
    int k = 0;

    if (!text || strlen(text) >= sizeof buffer)
        return fail(m, "bad list");
    strcpy(buffer, text);
    item = buffer;
    for (;;) {
        char *comma = strchr(item, ',');

        if (comma)
            *comma = '\0';
        if (k == count)
            return fail(m, "list '%s' has more than %d values", text, count);
        if (parse_real(m, item, &out[k]) != 0)
            return -1;
        k++;
        if (!comma)
            break;
        item = comma + 1;
    }
    if (k != count)
        return fail(m, "list '%s' needs %d values", text, count);
    return 0;
}

/* ---------------------------------------------------------------------------
 * Zone entries
 * ------------------------------------------------------------------------- */
static int fixed(double value, double scale)
{
    double scaled = value * scale;
    int rounded = (int)(scaled >= 0.0 ? floor(scaled + 0.5) : -floor(-scaled + 0.5));

    if (rounded > 127)
        rounded = 127;
    if (rounded < -128)
        rounded = -128;
    return rounded;
}

static int target_preset(const char *name, double *taps)
{
    static const struct {
        const char *name;
        double      taps[3];
    } presets[] = {
        {"pr2",  {1.0, 2.0,  1.0  }},
        {"gpr1", {1.0, 0.5,  0.0  }},
        {"gpr2", {1.0, 1.0,  0.25 }},
        {"gpr3", {1.0, 1.25, 0.375}},
    };
    size_t k;

    for (k = 0; k < sizeof presets / sizeof presets[0]; k++) {
        if (strcmp(presets[k].name, name) == 0) {
            memcpy(taps, presets[k].taps, sizeof presets[k].taps);
            return 0;
        }
    }
    return -1;
}

static void put_field(uint32_t *word, int lsb, int width, uint32_t value)
{
    int k;

    for (k = 0; k < width; k++) {
        int bit = lsb + k;
        uint32_t one = 1u << (bit % 32);

        if ((value >> k) & 1u)
            word[bit / 32] |= one;
        else
            word[bit / 32] &= ~one;
    }
}

static int zone_valid(const zone_t *z)
{
    uint32_t step = z->word[0] & 0xFFFFFFu;
    uint32_t budget = (z->word[0] >> 24) & 0xFu;

    return z->loaded && ((z->word[0] >> 31) & 1u) && step >= KKP_STEP_MIN &&
           step <= KKP_STEP_MAX && budget != 0;
}

static void fill_result(model_t *m, const cap_sector_t *cs, long long word,
                        const uint64_t *beats);

/* A queued write made illegal still takes its fragments and its 512 beats a
 * sector, drives no NRZ, and reports each sector failed with the illegal
 * flag, keeping the aborted flag of a sector whose gates never come. */
static void write_illegal(model_t *m, const command_t *c)
{
    const long long keep = (0xFFFFFFFFll) | (1ll << (48 + KKP_F_ABORTED));
    size_t s;

    queue_truncate(&m->nrz, c->nrz_base);
    for (s = c->stat_base; s < c->stat_base + (size_t)c->count; s++) {
        expect_t *e = (expect_t *)queue_at(&m->stat, s);

        if (!e)
            continue;
        e->word = ((long long)KKP_ST_WRITE << 60) | (1ll << (48 + KKP_F_ILLEGAL)) |
                  (e->word & keep);
        e->mask = MASK_ALL;
    }
}

/* Queued reads and writes that the write of an invalid entry makes illegal.
 * They keep their fragments, whose samples or write data are discarded, on
 * the zone port that the command before the first of them left. Their read
 * sectors report failed with the illegal flag and zero data beats, and are
 * never captured. */
static int requeue_illegal(model_t *m, int index, int n)
{
    uint32_t port[8];
    long long first = -1;
    long long k;
    size_t s;

    for (k = m->commands - 1; k >= 0 && n > 0; k--) {
        const command_t *c = &m->command[k];

        if (c->kind == CMD_SERVO)
            continue;
        if (c->zone != index || c->illegal)
            return fail(m, "a command queued behind an invalid entry must be a legal command of zone %d",
                        index);
        first = k;
        n--;
    }
    if (n > 0)
        return fail(m, "fewer queued commands than the zone line names");

    memset(port, 0, sizeof port);
    port[0] = 8388608u | (1u << 24);
    if (first > 0)
        memcpy(port, m->command[first - 1].regs.zone, sizeof port);

    for (k = first; k < m->commands; k++) {
        command_t *c = &m->command[k];

        memcpy(c->regs.zone, port, sizeof c->regs.zone);
        if (c->kind == CMD_SERVO)
            continue;
        c->illegal = 1;
        if (c->kind == CMD_WRITE) {
            write_illegal(m, c);
            continue;
        }
        for (s = c->frag_base; s < c->frag_base + c->frag_count; s++) {
            cap_frag_t *f = (cap_frag_t *)queue_at(&m->cap_frag, s);

            if (f)
                f->sector = -1;
        }
        for (s = c->cap_base; s < c->cap_base + (size_t)c->count; s++) {
            cap_sector_t *cs = (cap_sector_t *)queue_at(&m->cap_sector, s);

            if (cs)
                fill_result(m, cs, ((long long)KKP_ST_READ << 60) | (1ll << (48 + KKP_F_ILLEGAL)) |
                                       (long long)cs->lba,
                            NULL);
        }
    }
    memcpy(m->zone_port, port, sizeof m->zone_port);
    return 0;
}

/* The last n reads or writes fed were still queued when the write of zone
 * entry index completed, so they take the new entry at their dispatch. Each
 * must name that entry and be legal with the old entry. A new entry that is
 * not valid makes them illegal. */
static int requeue(model_t *m, int index, int n)
{
    const zone_t *z = &m->zone[index];
    long long k;
    size_t s;

    if (!zone_valid(z))
        return requeue_illegal(m, index, n);
    for (k = m->commands - 1; k >= 0 && n > 0; k--) {
        command_t *c = &m->command[k];

        if (c->kind == CMD_SERVO)
            continue;
        if (c->zone != index || c->illegal)
            return fail(m, "a queued command must be a legal command of zone %d", index);
        memcpy(c->regs.zone, z->word, sizeof c->regs.zone);
        c->ratio = z->ratio;
        if (c->kind == CMD_READ) {
            for (s = c->cap_base; s < c->cap_base + (size_t)c->count; s++) {
                cap_sector_t *cs = (cap_sector_t *)queue_at(&m->cap_sector, s);

                if (cs)
                    cs->budget = (int)((z->word[0] >> 24) & 15u);
            }
        }
        n--;
    }
    if (n > 0)
        return fail(m, "fewer queued commands than the zone line names");
    memcpy(m->zone_port, z->word, sizeof m->zone_port);
    return 0;
}

static int do_zone(model_t *m, tokens_t *t)
{
    zone_t z;
    long long index;
    long long number;
    double ratio = 0.9375;
    double taps[3];
    double seed[2][12];
    const char *text;
    long long step;
    int budget = 3;
    int freeze = 0;
    int valid = 1;
    int queued = 0;
    int reader;
    int k;
    action_t act;

    if (t->count < 2 || t->value[1])
        return fail(m, "zone needs an entry number");
    if (parse_int(m, t->key[1], 0, ZONES - 1, &index) != 0)
        return -1;
    t->used[1] = 1;

    if ((text = find(t, "ratio")) && parse_real(m, text, &ratio) != 0)
        return -1;
    if (ratio <= 0.0)
        return fail(m, "ratio must be positive");
    step = (long long)floor(4194304.0 / ratio + 0.5);
    if ((text = find(t, "step"))) {
        if (parse_int(m, text, 0, 0xFFFFFF, &step) != 0)
            return -1;
        ratio = 4194304.0 / (double)(step ? step : 1);
    }
    if (step > 0xFFFFFF)
        return fail(m, "ratio %g gives a step beyond 24 bits", ratio);

    target_preset("gpr3", taps);
    if ((text = find(t, "target"))) {
        if (target_preset(text, taps) != 0 && parse_list(m, text, taps, 3) != 0)
            return fail(m, "unknown target '%s'", text);
    }
    if ((text = find(t, "budget"))) {
        if (parse_int(m, text, 0, 15, &number) != 0)
            return -1;
        budget = (int)number;
    }
    if ((text = find(t, "freeze"))) {
        if (parse_int(m, text, 0, 1, &number) != 0)
            return -1;
        freeze = (int)number;
    }
    if ((text = find(t, "valid"))) {
        if (parse_int(m, text, 0, 1, &number) != 0)
            return -1;
        valid = (int)number;
    }

    /* default seed: unit cursor (tap 3) on reader 0 */
    memset(seed, 0, sizeof seed);
    seed[0][3] = 1.0;
    if ((text = find(t, "seed0")) && parse_list(m, text, seed[0], 12) != 0)
        return -1;
    if ((text = find(t, "seed1")) && parse_list(m, text, seed[1], 12) != 0)
        return -1;
    if ((text = find(t, "queued"))) {
        if (parse_int(m, text, 0, 8, &number) != 0)
            return -1;
        queued = (int)number;
    }
    if (leftover(m, t, 2) != 0)
        return -1;

    memset(&z, 0, sizeof z);
    put_field(z.word, 0, 24, (uint32_t)step);
    put_field(z.word, 24, 4, (uint32_t)budget);
    put_field(z.word, 28, 1, (uint32_t)freeze);
    put_field(z.word, 31, 1, (uint32_t)valid);
    for (k = 0; k < 3; k++)
        put_field(z.word, 32 + 8 * k, 8, (uint32_t)fixed(taps[k], 32.0) & 0xFFu);
    for (reader = 0; reader < 2; reader++)
        for (k = 0; k < 12; k++)
            put_field(z.word, 64 + 96 * reader + 8 * k, 8,
                      (uint32_t)fixed(seed[reader][k], 64.0) & 0xFFu);
    z.ratio = ratio;
    z.loaded = 1;
    m->zone[index] = z;
    if (queued != 0 && requeue(m, (int)index, queued) != 0)
        return -1;

    for (k = 0; k < 8; k++) {
        act.kind = KKP_ACT_APB_WRITE;
        act.a = REG_ZONE_W0 + 4 * k;
        act.b = z.word[k];
        queue_push(&m->actions, &act);
    }
    act.kind = KKP_ACT_APB_WRITE;
    act.a = REG_ZONE_CMD;
    act.b = index;
    queue_push(&m->actions, &act);
    return 0;
}

/* ---------------------------------------------------------------------------
 * Channel settings
 * ------------------------------------------------------------------------- */
static int do_channel(model_t *m, tokens_t *t)
{
    static const struct {
        const char *key;
        size_t      offset;
    } reals[] = {
        {"density", offsetof(kkp_chan_cfg_t, density)},
        {"snr",     offsetof(kkp_chan_cfg_t, snr_db)},
        {"snr2",    offsetof(kkp_chan_cfg_t, snr2_db)},
        {"jitter",  offsetof(kkp_chan_cfg_t, jitter)},
        {"offset",  offsetof(kkp_chan_cfg_t, offset)},
        {"skew",    offsetof(kkp_chan_cfg_t, skew)},
        {"amp",     offsetof(kkp_chan_cfg_t, amp)},
        {"dc",      offsetof(kkp_chan_cfg_t, dc)},
        {"asym",    offsetof(kkp_chan_cfg_t, asym)},
        {"precomp", offsetof(kkp_chan_cfg_t, pcshift)},
        {"lead",    offsetof(kkp_chan_cfg_t, lead)},
        {"lag",     offsetof(kkp_chan_cfg_t, lag)},
        {"gap",     offsetof(kkp_chan_cfg_t, gap)},
        {"wedge",   offsetof(kkp_chan_cfg_t, wedge)},
        {"idle",    offsetof(kkp_chan_cfg_t, idle)},
    };
    kkp_chan_cfg_t cfg = m->chan;
    const char *text;
    long long number;
    size_t k;

    for (k = 0; k < sizeof reals / sizeof reals[0]; k++) {
        if ((text = find(t, reals[k].key)) &&
            parse_real(m, text, (double *)((char *)&cfg + reals[k].offset)) != 0)
            return -1;
    }
    if ((text = find(t, "seed"))) {
        if (parse_int(m, text, 0, 0x7FFFFFFFFFFFFFFFll, &number) != 0)
            return -1;
        cfg.seed = (uint64_t)number;
        kkp_rng_seed(&m->rng, cfg.seed);
    }
    if ((text = find(t, "data"))) {
        if (parse_int(m, text, 0, 0x7FFFFFFFFFFFFFFFll, &number) != 0)
            return -1;
        m->data_seed = (uint64_t)number;
    }
    if ((text = find(t, "wedges"))) {
        if (parse_int(m, text, 0, 256, &number) != 0)
            return -1;
        cfg.wedge_every = (int)number;
    }
    if ((text = find(t, "media"))) {
        if (strcmp(text, "perp") == 0)
            cfg.perp = 1;
        else if (strcmp(text, "long") == 0)
            cfg.perp = 0;
        else
            return fail(m, "media is perp or long");
    }
    if ((text = find(t, "preamble"))) {
        if (strcmp(text, "pattern") == 0)
            cfg.pre_fund = 0;
        else if (strcmp(text, "fundamental") == 0)
            cfg.pre_fund = 1;
        else
            return fail(m, "preamble is pattern or fundamental");
    }
    if ((text = find(t, "noise"))) {
        if (strcmp(text, "on") == 0)
            cfg.noise = 1;
        else if (strcmp(text, "off") == 0)
            cfg.noise = 0;
        else
            return fail(m, "noise is on or off");
    }
    if (leftover(m, t, 1) != 0)
        return -1;
    if (cfg.density <= 0.1 || cfg.density > 8.0)
        return fail(m, "density must be 0.1 to 8");
    if (cfg.lead < 0.0 || cfg.lead > 64.0)
        return fail(m, "gate lead must be 0 to 64 bits");
    /* at most 8 bits pass per cycle, and the gate must stay low four cycles */
    if (cfg.lag < 0.0 || cfg.gap < cfg.lead + cfg.lag + 40.0)
        return fail(m, "gap must leave the gate low for 40 bits between fragments");
    if (cfg.wedge < cfg.gap)
        return fail(m, "wedge must be at least the gap");
    m->chan = cfg;
    return 0;
}

/* ---------------------------------------------------------------------------
 * Impairments for the next read
 * ------------------------------------------------------------------------- */
static int do_impair(model_t *m, tokens_t *t, int is_drop)
{
    impair_t imp;
    const char *text;
    long long number;
    int from = is_drop == 1 ? 2 : 1;

    memset(&imp, 0, sizeof imp);
    imp.is_drop = is_drop;
    imp.asp.amplitude = 6.0;
    if (parse_int(m, find(t, "sector"), 0, 511, &number) != 0)
        return -1;
    imp.sector = (int)number;
    if ((text = find(t, "frag"))) {
        if (parse_int(m, text, 0, 1, &number) != 0)
            return -1;
        imp.frag = (int)number;
    }
    if (is_drop == 2) {
        imp.fault = 1;
        if (parse_int(m, find(t, "lead"), -4096, 4096, &number) != 0)
            return -1;
        imp.lead = (int)number;
        if ((text = find(t, "fault"))) {
            if (parse_int(m, text, 0, 1, &number) != 0)
                return -1;
            imp.fault = (int)number;
        }
    } else if (is_drop == 1) {
        if (parse_real(m, find(t, "at"), &imp.drop_at) != 0)
            return -1;
        if ((text = find(t, "next"))) {
            if (parse_int(m, text, 1, 4096, &number) != 0)
                return -1;
            imp.next = (int)number;
        }
    } else if (is_drop == IMPAIR_OVERRUN) {
        /* the sector alone, no fields */
    } else if (is_drop == IMPAIR_BURST) {
        if (parse_real(m, find(t, "start"), &imp.asp.start) != 0 ||
            parse_real(m, find(t, "len"), &imp.asp.length) != 0 ||
            parse_real(m, find(t, "snr"), &imp.burst_snr) != 0)
            return -1;
    } else {
        if (parse_real(m, find(t, "start"), &imp.asp.start) != 0 ||
            parse_real(m, find(t, "len"), &imp.asp.length) != 0)
            return -1;
        if ((text = find(t, "amp")) && parse_real(m, text, &imp.asp.amplitude) != 0)
            return -1;
    }
    if (leftover(m, t, from) != 0)
        return -1;
    m->pend = (impair_t *)realloc(m->pend, (size_t)(m->pending + 1) * sizeof *m->pend);
    m->pend[m->pending++] = imp;
    return 0;
}

/* ---------------------------------------------------------------------------
 * Expected results of a command
 * ------------------------------------------------------------------------- */
static void push_status(model_t *m, int kind, int ok, int flags, int iterations, int unsat,
                        uint32_t lba, long long mask)
{
    expect_t e;

    e.word = ((long long)kind << 60) | ((long long)ok << 59) | ((long long)flags << 48) |
             ((long long)iterations << 44) | ((long long)unsat << 32) | (long long)lba;
    e.mask = mask;
    e.ready = 1;
    e.last_frag = -1;
    e.sector = -1;
    queue_push(&m->stat, &e);
}

static const impair_t *impair_of(const command_t *c, int sector, int frag, int is_drop)
{
    int k;

    for (k = 0; k < c->impairs; k++)
        if (c->impair[k].sector == sector && c->impair[k].frag == frag &&
            c->impair[k].is_drop == is_drop)
            return &c->impair[k];
    return NULL;
}

static void push_frag(model_t *m, int sector, int bits, int first)
{
    cap_frag_t f;

    memset(&f, 0, sizeof f);
    f.sector = sector;
    f.bits = bits;
    f.first = first;
    queue_push(&m->cap_frag, &f);
}

/* First fragment of a sector, counted over the command's fragments */
static int first_frag_of(const command_t *c, int sector)
{
    return sector + (c->split && sector > c->split_sector);
}

/* A sector whose first gate never comes before the abort */
static int stopped(const command_t *c, int sector)
{
    return c->stop >= 0 && first_frag_of(c, sector) >= c->stop;
}

static void push_zero_beats(model_t *m)
{
    beat_t b;
    int k;

    for (k = 0; k < KKP_BEATS; k++) {
        memset(&b, 0, sizeof b);
        b.last = k == KKP_BEATS - 1;
        b.known = 1;
        b.ready = 1;
        queue_push(&m->rdata, &b);
    }
}

static void expect_read(model_t *m, const command_t *c)
{
    size_t base = queue_seq(&m->cap_frag);
    int sector;
    int k;

    /* fragments in the order the read chain will see them */
    for (sector = 0; sector < c->count; sector++) {
        int id = c->illegal ? -1 : (int)queue_seq(&m->cap_sector) + sector;

        if (stopped(c, sector))
            break;
        if (c->split && sector == c->split_sector) {
            push_frag(m, id, 8 * c->split_bytes, 0);
            push_frag(m, id, KKP_CW_BITS - 8 * c->split_bytes, 8 * c->split_bytes);
        } else {
            push_frag(m, id, KKP_CW_BITS, 0);
        }
    }
    if (c->split && c->split_sector >= c->count && !stopped(c, c->count))
        push_frag(m, -1, KKP_CW_BITS, 0);

    for (sector = 0; sector < c->count; sector++) {
        uint32_t lba = (uint32_t)(c->lba + (uint64_t)sector);
        long long last_frag = (long long)base + sector +
                              (c->split && (sector >= c->split_sector || sector == c->count - 1));
        int aborted = stopped(c, sector) ? 1 << KKP_F_ABORTED : 0;

        if (c->illegal || aborted) {
            push_status(m, KKP_ST_READ, 0, (c->illegal ? 1 << KKP_F_ILLEGAL : 0) | aborted, 0, 0,
                        lba, MASK_ALL);
            if (!aborted)
                ((expect_t *)queue_at(&m->stat, queue_seq(&m->stat) - 1))->last_frag = last_frag;
            push_zero_beats(m);
        } else {
            expect_t e;
            beat_t b;
            cap_sector_t cs;

            /* filled in when the sector has passed the read chain */
            memset(&cs, 0, sizeof cs);
            cs.lba = lba;
            cs.frags = (c->split && sector == c->split_sector) ? 2 : 1;
            cs.iters = (int)(m->dec_cfg & 15u);
            cs.budget = (int)((c->regs.zone[0] >> 24) & 15u);
            cs.overrun = impair_of(c, sector, 0, IMPAIR_OVERRUN) != NULL;
            cs.stat_seq = queue_seq(&m->stat);
            cs.beat_seq = queue_seq(&m->rdata);
            cs.llr = (int8_t *)calloc(KKP_CW_BITS, 1);
            cs.keep = c->keep;
            cs.avg = c->avg;
            cs.lba48 = (c->lba + (uint64_t)sector) & 0xFFFFFFFFFFFFull;
            cs.kept = -1;
            queue_push(&m->cap_sector, &cs);
            memset(&e, 0, sizeof e);
            memset(&b, 0, sizeof b);
            e.last_frag = last_frag;
            e.sector = (long long)queue_seq(&m->cap_sector) - 1;
            queue_push(&m->stat, &e);
            for (k = 0; k < KKP_BEATS; k++)
                queue_push(&m->rdata, &b);
        }
    }
}

static void expect_write(model_t *m, const command_t *c)
{
    static uint64_t beats[KKP_BEATS];
    static uint8_t info[KKP_INFO_BITS];
    static uint8_t cw[KKP_CW_BITS];
    static uint8_t frame[KKP_FRAG_MAX];
    static uint8_t code[KKP_FRAG_MAX];
    int sector;
    int k;

    for (sector = 0; sector < c->count; sector++) {
        uint32_t lba = (uint32_t)(c->lba + (uint64_t)sector);
        int split = (c->split && sector == c->split_sector) ? c->split_bytes : 0;
        const impair_t *late = impair_of(c, sector, 0, 2);
        int faulted = late && late->fault;
        int first = sector + (c->split && sector > c->split_sector);
        int aborted = c->stop >= 0 && first + kkp_frag_count(split) > c->stop;
        int frag;
        beat_t b;

        kkp_user_data(c->data_seed, lba, beats);
        for (k = 0; k < KKP_BEATS; k++) {
            memset(&b, 0, sizeof b);
            b.beat = (long long)beats[k];
            b.last = k == KKP_BEATS - 1;
            b.known = 1;
            b.ready = 1;
            if (k == 0 && late) {
                b.held = 1;
                b.hold_lead = late->lead;
                b.hold_cmd = c->index;
                b.hold_frag = sector + (c->split && sector > c->split_sector);
            }
            queue_push(&m->wdata, &b);
        }
        if (c->illegal) {
            push_status(m, KKP_ST_WRITE, 0,
                        1 << KKP_F_ILLEGAL | (aborted ? 1 << KKP_F_ABORTED : 0), 0, 0, lba,
                        MASK_ALL);
            continue;
        }

        kkp_info_bits(beats, lba, info);
        kkp_code_encode(&m->code, info, cw);
        for (frag = 0; frag < kkp_frag_count(split); frag++) {
            const impair_t *drop = impair_of(c, sector, frag, 1);

            if (drop && drop->drop_at < kkp_frame(cw, split, frag, frame))
                faulted = 1;
        }
        for (frag = 0; frag < kkp_frag_count(split); frag++) {
            int bits = kkp_frame(cw, split, frag, frame);

            if (c->stop >= 0 && first + frag >= c->stop)
                break;
            kkp_precomp(frame, bits, m->precomp_table, code);
            kkp_medium_expect(m->medium, m->wr_frags, lba, frag, bits);
            for (k = 0; k < bits; k += 8) {
                nrz_t n;
                int j;

                n.data = 0;
                n.pcomp = 0;
                n.frag = m->wr_frags;
                n.cut = faulted;
                for (j = 0; j < 8; j++) {
                    n.data |= frame[k + j] << j;
                    n.pcomp |= code[k + j] << (2 * j);
                }
                queue_push(&m->nrz, &n);
            }
            m->wr_frags++;
        }
        if (aborted)
            push_status(m, KKP_ST_WRITE, 0, 1 << KKP_F_ABORTED, 0, 0, lba, MASK_ALL);
        else if (faulted)
            push_status(m, KKP_ST_WRITE, 0, 1 << KKP_F_WFAULT, 0, 0, lba, MASK_ALL);
        else
            push_status(m, KKP_ST_WRITE, 1, 0, 0, 0, lba, MASK_ALL);
    }

    /* an illegal command still takes every fragment that gets a gate */
    if (c->illegal && c->count > 0) {
        int frags = c->count + c->split;

        m->wr_frags += c->stop >= 0 && c->stop < frags ? c->stop : frags;
    }
}

/* ---------------------------------------------------------------------------
 * Read, write and servo lines
 * ------------------------------------------------------------------------- */
/* RRO fields recorded after burst D, and a servo gate that falls early */
static int servo_rro(model_t *m, tokens_t *t, kkp_sv_cmd_t *sv)
{
    const char *text;
    double value[2];
    long long number;

    sv->drop = -1;
    if ((text = find(t, "rro"))) {
        if (parse_list(m, text, value, 2) != 0)
            return -1;
        if (value[0] != floor(value[0]) || value[1] != floor(value[1]) ||
            fabs(value[0]) > 32768.0 || fabs(value[1]) > 32768.0)
            return fail(m, "rro values are integers of at most 16 bits");
        sv->recorded = KKP_SV_REC_FIELDS;
        sv->rro_read = (int)value[0];
        sv->rro_write = (int)value[1];
    }
    if ((text = find(t, "rro_parity"))) {
        if (strcmp(text, "read") == 0)
            sv->recorded |= KKP_SV_REC_PAR_RD;
        else if (strcmp(text, "write") == 0)
            sv->recorded |= KKP_SV_REC_PAR_WR;
        else if (strcmp(text, "both") == 0)
            sv->recorded |= KKP_SV_REC_PAR_RD | KKP_SV_REC_PAR_WR;
        else
            return fail(m, "rro_parity is read, write or both");
    }
    if ((text = find(t, "rro_mark"))) {
        if (strcmp(text, "erased") == 0)
            sv->recorded |= KKP_SV_REC_ERASED;
        else if (strcmp(text, "on") != 0)
            return fail(m, "rro_mark is on or erased");
    }
    if (sv->recorded && !(sv->recorded & KKP_SV_REC_FIELDS))
        return fail(m, "rro_parity and rro_mark need rro");
    if ((text = find(t, "drop"))) {
        if (parse_int(m, text, 64, 65535, &number) != 0)
            return -1;
        sv->drop = (int)number;
    }
    return 0;
}

static int do_command(model_t *m, tokens_t *t, int kind)
{
    command_t c;
    action_t act;
    const char *text;
    long long number;
    uint64_t word;

    memset(&c, 0, sizeof c);
    c.kind = kind;
    c.index = m->commands;
    c.chan = m->chan;
    c.data_seed = m->data_seed;
    c.stop = -1;

    if (kind == CMD_SERVO) {
        kkp_sv_cmd_t sv;
        double asp[3];

        memset(&sv, 0, sizeof sv);
        sv.mark = 1;
        sv.width = 1.0;
        if (parse_int(m, find(t, "wedge"), 0, 0xFFFF, &number) != 0)
            return -1;
        c.wedge = (int)number;
        sv.wedge = c.wedge;
        if ((text = find(t, "track"))) {
            if (parse_int(m, text, 0, 0xFFFF, &number) != 0)
                return -1;
            sv.track = (int)number;
        }
        if ((text = find(t, "pos")) && parse_real(m, text, &sv.pos) != 0)
            return -1;
        if ((text = find(t, "width")) && parse_real(m, text, &sv.width) != 0)
            return -1;
        if ((text = find(t, "shift")) && parse_real(m, text, &sv.shift) != 0)
            return -1;
        if ((text = find(t, "mark"))) {
            if (strcmp(text, "on") != 0 && strcmp(text, "off") != 0)
                return fail(m, "mark is on or off");
            sv.mark = strcmp(text, "on") == 0;
        }
        if ((text = find(t, "ta"))) {
            if (parse_list(m, text, asp, 3) != 0)
                return -1;
            sv.asp.start = asp[0];
            sv.asp.length = asp[1];
            sv.asp.amplitude = asp[2];
        }
        if (servo_rro(m, t, &sv) != 0)
            return -1;
        if (leftover(m, t, 1) != 0)
            return -1;
        if (sv.pos < -1.0 || sv.pos > 1.0)
            return fail(m, "pos must be -1 to 1 track");
        if (sv.width < 0.25 || sv.width > 2.0)
            return fail(m, "width must be 0.25 to 2 tracks");
        if (sv.shift < -64.0 || sv.shift > 64.0)
            return fail(m, "shift must be -64 to 64 samples");
        if (kkp_sv_add(m->sv, m->commands, &sv) != 0)
            return fail(m, "rro values must fit SV_RRO.BITS as two's complement numbers");

        /* the wedge is read at the data rate of the zone last commanded */
        c.ratio = m->last_ratio;
        for (number = m->commands - 1; number >= 0; number--) {
            if (m->command[number].kind != CMD_SERVO) {
                c.ratio = m->command[number].ratio;
                break;
            }
        }
        word = ((uint64_t)3 << 60) | ((uint64_t)c.wedge << 44);
    } else {
        if (parse_int(m, find(t, "zone"), 0, ZONES - 1, &number) != 0)
            return -1;
        c.zone = (int)number;
        if (parse_int(m, find(t, "count"), 0, 511, &number) != 0)
            return -1;
        c.count = (int)number;
        c.lba = (uint64_t)c.zone << 16;
        if ((text = find(t, "lba"))) {
            if (parse_int(m, text, 0, 0xFFFFFFFFFFFFll, &number) != 0)
                return -1;
            c.lba = (uint64_t)number;
        }
        if ((text = find(t, "split"))) {
            char buffer[64];
            char *at;

            if (strlen(text) >= sizeof buffer || !(at = strchr(strcpy(buffer, text), '@')))
                return fail(m, "split is SECTOR@BYTES");
            *at = '\0';
            if (parse_int(m, buffer, 0, 255, &number) != 0)
                return -1;
            c.split_sector = (int)number;
            if (parse_int(m, at + 1, 0, 8191, &number) != 0)
                return -1;
            c.split_bytes = (int)number;
            c.split = 1;
        }
        if ((text = find(t, "stop"))) {
            if (parse_int(m, text, 0, 512, &number) != 0)
                return -1;
            c.stop = (int)number;
            if (kind == CMD_READ && c.split && c.stop == c.split_sector + 1)
                return fail(m, "a read cannot stop inside its split sector");
        }
        if ((text = find(t, "take"))) {
            if (parse_int(m, text, 1, 4096, &number) != 0)
                return -1;
            c.take = (int)number;
        }
        if (kind == CMD_READ) {
            int k;

            for (k = 1; k < t->count; k++) {
                if (t->value[k] || t->used[k])
                    continue;
                if (strcmp(t->key[k], "keep") == 0)
                    c.keep = t->used[k] = 1;
                else if (strcmp(t->key[k], "avg") == 0)
                    c.avg = t->used[k] = 1;
            }
        }
        if (leftover(m, t, 1) != 0)
            return -1;
        if (!m->code_ok)
            return fail(m, "%s", m->code_error);

        c.illegal = !zone_valid(&m->zone[c.zone]) || c.count == 0 || c.count > 256 ||
                    (c.split && (c.split_sector >= c.count || c.split_bytes < KKP_SPLIT_MIN ||
                                 c.split_bytes > KKP_SPLIT_MAX)) ||
                    ((c.keep || c.avg) && c.count != 1);
        c.ratio = m->zone[c.zone].loaded ? m->zone[c.zone].ratio : m->last_ratio;
        if (c.ratio < 0.5 || c.ratio > 0.99)
            c.ratio = m->last_ratio;
        word = ((uint64_t)kind << 60) | ((uint64_t)c.zone << 54) | ((uint64_t)c.count << 45) |
               ((uint64_t)c.split << 44) | ((uint64_t)c.split_sector << 36) |
               ((uint64_t)c.split_bytes << 23) | ((uint64_t)c.keep << 22) |
               ((uint64_t)c.avg << 21);
    }

    /* The zone port takes every valid entry, an invalid one leaves it. */
    c.regs = m->regs;
    memcpy(c.regs.zone, m->zone_port, sizeof c.regs.zone);
    if (kind != CMD_SERVO && zone_valid(&m->zone[c.zone])) {
        memcpy(c.regs.zone, m->zone[c.zone].word, sizeof c.regs.zone);
        memcpy(m->zone_port, c.regs.zone, sizeof m->zone_port);
    }
    if (kind == CMD_READ || kind == CMD_WRITE) {
        c.impairs = m->pending;
        c.impair = m->pend;
        m->pending = 0;
        m->pend = NULL;
    }

    c.cap_base = queue_seq(&m->cap_sector);
    c.frag_base = queue_seq(&m->cap_frag);
    c.stat_base = queue_seq(&m->stat);
    c.nrz_base = queue_seq(&m->nrz);
    if (kind == CMD_READ) {
        expect_read(m, &c);
        c.frag_count = queue_seq(&m->cap_frag) - c.frag_base;
    }
    m->command = (command_t *)realloc(m->command, (size_t)(m->commands + 1) * sizeof *m->command);
    m->command[m->commands++] = c;

    act.kind = KKP_ACT_CMD;
    act.a = (long long)word;
    act.b = c.index;
    queue_push(&m->actions, &act);
    if (kind != CMD_SERVO) {
        act.a = (long long)(c.lba & 0xFFFFFFFFFFFFull);
        queue_push(&m->actions, &act);
    }

    if (kind == CMD_WRITE)
        expect_write(m, &c);

    /* store order: keep and avg reads, and the sectors of legal writes */
    if (kind != CMD_SERVO && !c.illegal) {
        int sector;

        for (sector = 0; sector < c.count; sector++) {
            avg_item_t item;

            if (stopped(&c, sector) || (kind == CMD_READ && !c.keep && !c.avg))
                continue;
            memset(&item, 0, sizeof item);
            item.kind = kind == CMD_READ ? ITEM_READ : ITEM_WRITE;
            item.command = c.index;
            item.sector = sector;
            item.cap = kind == CMD_READ ? (long long)(c.cap_base + (size_t)sector) : -1;
            item.lba = (c.lba + (uint64_t)sector) & 0xFFFFFFFFFFFFull;
            m->item = (avg_item_t *)realloc(m->item, (size_t)(m->items + 1) * sizeof *m->item);
            m->item[m->items++] = item;
        }
    }
    return 0;
}

static int do_stats(model_t *m, tokens_t *t)
{
    action_t act;
    int k;

    if (t->count != 2 || t->value[1] ||
        (strcmp(t->key[1], "read") != 0 && strcmp(t->key[1], "snap") != 0 &&
         strcmp(t->key[1], "clear") != 0))
        return fail(m, "stats takes 'read', 'snap' or 'clear'");
    act.a = 0;
    act.b = 0;
    if (strcmp(t->key[1], "clear") == 0) {
        act.kind = KKP_ACT_STAT_CLEAR;
        act.a = REG_CTRL;
        act.b = 2;
        queue_push(&m->actions, &act);
        return 0;
    }
    if (strcmp(t->key[1], "read") == 0) {
        act.kind = KKP_ACT_DRAIN;
        queue_push(&m->actions, &act);
    }
    act.kind = KKP_ACT_STAT_SNAP;
    act.a = REG_STAT_SNAP;
    act.b = 1;
    queue_push(&m->actions, &act);
    act.b = 0;
    act.kind = ACT_STAT_OK;
    act.a = REG_STAT_OK;
    queue_push(&m->actions, &act);
    act.kind = ACT_STAT_FAIL;
    act.a = REG_STAT_FAIL;
    queue_push(&m->actions, &act);
    act.kind = ACT_STAT_SNR;
    act.a = REG_STAT_SNR;
    queue_push(&m->actions, &act);
    for (k = 0; k < 16; k++) {
        act.kind = ACT_STAT_HIST;
        act.a = REG_STAT_HIST + 4 * k;
        act.b = k;
        queue_push(&m->actions, &act);
    }
    return 0;
}

void kkp_model_stat_mark(void *model, int kind)
{
    model_t *m = (model_t *)model;

    if (kind == KKP_ACT_STAT_SNAP) {
        m->snap_ok = m->stat_ok;
        m->snap_fail = m->stat_fail;
        memcpy(m->snap_hist, m->stat_hist, sizeof m->snap_hist);
        m->snap_snr_latest = m->snr_latest;
        m->snap_snr_lowest = m->snr_lowest;
        m->snap_snr_unknown = m->snr_unknown;
    } else if (kind == KKP_ACT_STAT_CLEAR) {
        m->stat_ok = 0;
        m->stat_fail = 0;
        memset(m->stat_hist, 0, sizeof m->stat_hist);
        m->snr_latest = 0;
        m->snr_lowest = 0x7FFF;
        m->snr_unknown = 0;
    }
}

/* "wait played", "wait status", "wait cycles=N" and "abort" */
static int do_wait(model_t *m, tokens_t *t, int abort)
{
    action_t act;
    long long number;

    act.kind = KKP_ACT_WAIT_PLAYED;
    act.a = m->commands - 1;
    act.b = 0;
    if (abort) {
        if (t->count != 1)
            return fail(m, "abort takes no fields");
        queue_push(&m->actions, &act);
        act.kind = KKP_ACT_APB_WRITE;
        act.a = REG_CTRL;
        act.b = 1;
        queue_push(&m->actions, &act);
        return 0;
    }
    if (t->count == 2 && strcmp(t->key[1], "played") == 0 && !t->value[1]) {
        queue_push(&m->actions, &act);
        return 0;
    }
    if (t->count == 2 && strcmp(t->key[1], "status") == 0 && !t->value[1]) {
        act.kind = KKP_ACT_DRAIN;
        act.a = 0;
        queue_push(&m->actions, &act);
        return 0;
    }
    if (parse_int(m, find(t, "cycles"), 1, 10000000, &number) != 0 || leftover(m, t, 1) != 0)
        return -1;
    act.kind = KKP_ACT_WAIT_CYCLES;
    act.a = number;
    queue_push(&m->actions, &act);
    return 0;
}

static int do_reg(model_t *m, tokens_t *t)
{
    action_t act;
    long long address;
    long long value;

    if (t->count != 2 || !t->value[1])
        return fail(m, "reg takes ADDRESS=VALUE");
    if (parse_int(m, t->key[1], 0, 0xFFC, &address) != 0 ||
        parse_int(m, t->value[1], 0, 0xFFFFFFFFll, &value) != 0)
        return -1;
    if (address & 3)
        return fail(m, "register address must be word aligned");
    act.kind = KKP_ACT_APB_WRITE;
    act.a = address;
    act.b = value;
    queue_push(&m->actions, &act);
    switch (address) {
    case REG_TA_THR:    m->regs.ta_thr = (uint32_t)value;    break;
    case REG_TA_GUARD:  m->regs.ta_guard = (uint32_t)value;  break;
    case REG_SM_CFG:    m->regs.sm_cfg = (uint32_t)value;    break;
    case REG_SM_WIN:    m->regs.sm_win = (uint32_t)value;    break;
    case REG_LOOP_GAIN: m->regs.loop_gain = (uint32_t)value; break;
    case REG_LMS_GAIN:  m->regs.lms_gain = (uint32_t)value;  break;
    case REG_SKEW:      m->regs.skew = (uint32_t)value;      break;
    case REG_FE_CFG:    m->regs.fe_cfg = (uint32_t)value;    break;
    case REG_DEC_CFG:   m->dec_cfg = (uint32_t)value;        break;
    case REG_SNR_THR:   m->snr_thr = (uint32_t)value;        break;
    case REG_NP_IDX:    m->np_idx = (uint32_t)value;         break;
    case REG_NP_DATA:
        if ((m->np_idx & 15u) <= 8u)
            m->regs.np[m->np_idx & 15u] = (uint32_t)value;
        break;
    default:
        kkp_sv_reg(m->sv, (uint32_t)address, (uint32_t)value);
        break;
    }
    return 0;
}

/* "avg clear" and "avg stat" */
static int do_avg(model_t *m, tokens_t *t)
{
    action_t act;

    if (t->count != 2 || t->value[1] ||
        (strcmp(t->key[1], "clear") != 0 && strcmp(t->key[1], "stat") != 0))
        return fail(m, "avg takes 'clear' or 'stat'");
    act.b = 0;
    if (strcmp(t->key[1], "clear") == 0) {
        act.kind = KKP_ACT_APB_WRITE;
        act.a = REG_CTRL;
        act.b = CTRL_AVG_CLR;
        queue_push(&m->actions, &act);
        return 0;
    }
    act.kind = ACT_AVG_STAT;
    act.a = REG_AVG_STAT;
    queue_push(&m->actions, &act);
    act.kind = ACT_AVG_LBA;
    act.a = REG_AVG_LBA;
    queue_push(&m->actions, &act);
    return 0;
}

static int do_precomp(model_t *m, tokens_t *t)
{
    double table[4];
    action_t act;
    int k;

    if (parse_list(m, find(t, "table"), table, 4) != 0 || leftover(m, t, 1) != 0)
        return -1;
    for (k = 0; k < 4; k++) {
        if (table[k] < 0.0 || table[k] > 3.0 || table[k] != floor(table[k]))
            return fail(m, "precompensation codes are 0 to 3");
        m->precomp_table[k] = (int)table[k];
    }

    /* the block takes the same table through PCOMP */
    act.kind = KKP_ACT_APB_WRITE;
    act.a = REG_PCOMP;
    act.b = m->precomp_table[0] | m->precomp_table[1] << 2 | m->precomp_table[2] << 4 |
            m->precomp_table[3] << 6;
    queue_push(&m->actions, &act);
    return 0;
}

int kkp_model_line(void *model, const char *line)
{
    model_t *m = (model_t *)model;
    char buffer[1024];
    tokens_t t;
    int rc;

    m->error[0] = '\0';
    if (strlen(line) >= sizeof buffer)
        return fail(m, "line too long");
    strcpy(buffer, line);
    if (tokenize(buffer, &t) != 0)
        return fail(m, "too many fields");
    if (t.count == 0)
        return 0;
    if (t.value[0])
        return fail(m, "line starts with a field");

    if (strcmp(t.key[0], "zone") == 0)
        rc = do_zone(m, &t);
    else if (strcmp(t.key[0], "read") == 0)
        rc = do_command(m, &t, CMD_READ);
    else if (strcmp(t.key[0], "write") == 0)
        rc = do_command(m, &t, CMD_WRITE);
    else if (strcmp(t.key[0], "servo") == 0)
        rc = do_command(m, &t, CMD_SERVO);
    else if (strcmp(t.key[0], "stats") == 0)
        rc = do_stats(m, &t);
    else if (strcmp(t.key[0], "channel") == 0)
        rc = do_channel(m, &t);
    else if (strcmp(t.key[0], "asperity") == 0)
        rc = do_impair(m, &t, 0);
    else if (strcmp(t.key[0], "late") == 0)
        rc = do_impair(m, &t, 2);
    else if (strcmp(t.key[0], "wait") == 0)
        rc = do_wait(m, &t, 0);
    else if (strcmp(t.key[0], "abort") == 0)
        rc = do_wait(m, &t, 1);
    else if (strcmp(t.key[0], "burst") == 0)
        rc = do_impair(m, &t, IMPAIR_BURST);
    else if (strcmp(t.key[0], "overrun") == 0)
        rc = do_impair(m, &t, IMPAIR_OVERRUN);
    else if (strcmp(t.key[0], "gate") == 0 && t.count >= 2 && strcmp(t.key[1], "drop") == 0 &&
             !t.value[1]) {
        t.used[1] = 1;
        rc = do_impair(m, &t, 1);
    } else if (strcmp(t.key[0], "reg") == 0)
        rc = do_reg(m, &t);
    else if (strcmp(t.key[0], "precomp") == 0)
        rc = do_precomp(m, &t);
    else if (strcmp(t.key[0], "avg") == 0)
        rc = do_avg(m, &t);
    else
        rc = fail(m, "unknown command '%s'", t.key[0]);
    return rc;
}

int kkp_model_file(void *model, const char *path)
{
    FILE *file = fopen(path, "r");
    char line[1024];
    int rejected = 0;
    int number = 0;

    if (!file)
        return -1;
    while (fgets(line, sizeof line, file)) {
        number++;
        line[strcspn(line, "\r\n")] = '\0';
        if (kkp_model_line(model, line) != 0) {
            fprintf(stderr, "%s:%d: %s\n", path, number, kkp_model_error(model));
            rejected++;
        }
    }
    fclose(file);
    return rejected;
}

/* ---------------------------------------------------------------------------
 * Queues to the testbench
 * ------------------------------------------------------------------------- */
int kkp_model_next(void *model, int *kind, long long *a, long long *b)
{
    model_t *m = (model_t *)model;
    action_t act;

    if (!queue_pop(&m->actions, &act))
        return 0;
    *kind = act.kind;
    *a = act.a;
    *b = act.b;

    if (act.kind == KKP_ACT_APB_WRITE && act.a == REG_CTRL && (act.b & CTRL_AVG_CLR))
        m->clr_handed++;
    if (act.kind == ACT_AVG_STAT || act.kind == ACT_AVG_LBA) {
        avg_progress(m);
        *kind = KKP_ACT_APB_READ;
        if (act.kind == ACT_AVG_STAT)
            *b = (long long)m->store_reads | ((long long)(m->clr_handed > m->clr_applied) << 8) |
                 (long long)(((m->store_lba >> 32) & 0xFFFFu) << 16);
        else
            *b = (long long)(m->store_lba & 0xFFFFFFFFu);
    }

    /* a program without a testbench gets the mark when it takes the action */
    if (act.kind == KKP_ACT_STAT_SNAP || act.kind == KKP_ACT_STAT_CLEAR)
        kkp_model_stat_mark(m, act.kind);

    /* statistics registers read the last snapshot */
    if (act.kind == ACT_STAT_SNR) {
        *kind = m->snap_snr_unknown ? KKP_ACT_APB_PEEK : KKP_ACT_APB_READ;
        *b = ((long long)(m->snap_snr_lowest & 0xFFFF) << 16) | (m->snap_snr_latest & 0xFFFF);
    }
    if (act.kind == ACT_STAT_OK || act.kind == ACT_STAT_FAIL || act.kind == ACT_STAT_HIST) {
        *kind = KKP_ACT_APB_READ;
        if (act.kind == ACT_STAT_OK)
            *b = m->snap_ok;
        else if (act.kind == ACT_STAT_FAIL)
            *b = m->snap_fail;
        else
            *b = m->snap_hist[act.b & 15];
    }
    return 1;
}

/* Step at which a fragment's gate rises, counted from the next step (1) back
 * into the steps already played (0 is the last one) */
static long long gate_ahead(const model_t *m, int frag)
{
    const session_t *s = &m->session;
    double stride = m->lanes * s->advance;

    return (long long)ceil((s->frag[frag].gate_on - s->pos) / stride) + 1;
}

int kkp_model_wdata(void *model, long long *beat, int *last)
{
    model_t *m = (model_t *)model;
    const beat_t *head = (const beat_t *)queue_head(&m->wdata);
    const session_t *s = &m->session;
    beat_t b;

    if (head && head->held) {
        if (!s->active || s->cmd->index != head->hold_cmd || head->hold_frag >= s->frags)
            return 0;
        if (gate_ahead(m, head->hold_frag) > head->hold_lead)
            return 0;
    }
    if (!queue_pop(&m->wdata, &b))
        return 0;
    m->wdata_held = b.held;
    *beat = b.beat;
    *last = b.last;
    return 1;
}

/* SNR margin of a read sector from its last fragment's error power, as the
 * statistics registers keep it. */
static void snr_update(model_t *m, const expect_t *e)
{
    cap_frag_t *f = e->last_frag < 0 ? NULL
                                      : (cap_frag_t *)queue_at(&m->cap_frag, (size_t)e->last_frag);
    int power;
    int high = 0;
    int four;
    int log2;
    int margin;

    if (!f || !f->mse_known) {
        m->snr_unknown = 1;
        return;
    }
    power = f->mse;
    if (power > 1)
        while ((power >> (high + 1)) != 0)
            high++;
    four = ((power << (15 - high)) >> 11) & 15;
    log2 = 16 * high + four;
    margin = (int16_t)(m->snr_thr & 0xFFFFu) - (3 * log2 + log2 / 64);
    if (margin < -32768)
        margin = -32768;
    m->snr_latest = margin;
    if (margin < m->snr_lowest)
        m->snr_lowest = margin;
}

int kkp_model_exp_stat(void *model, long long *word, long long *mask)
{
    model_t *m = (model_t *)model;
    const expect_t *head = (const expect_t *)queue_head(&m->stat);
    expect_t e;

    if (!head || !head->ready || !queue_pop(&m->stat, &e))
        return 0;
    *word = e.word;
    *mask = e.mask;
    if (e.sector >= 0) {
        cap_sector_t *cs = (cap_sector_t *)queue_at(&m->cap_sector, (size_t)e.sector);

        if (cs && cs->it)
            it_free_columns(cs->it);
    }
    if (((unsigned long long)e.word >> 60) == KKP_ST_READ) {
        if ((e.word >> 59) & 1)
            m->stat_ok++;
        else
            m->stat_fail++;
        m->stat_hist[(e.word >> 44) & 15]++;
        snr_update(m, &e);
    }
    return 1;
}

int kkp_model_exp_rdata(void *model, long long *beat, int *last, int *known)
{
    model_t *m = (model_t *)model;
    const beat_t *head = (const beat_t *)queue_head(&m->rdata);
    beat_t b;

    if (!head || !head->ready || !queue_pop(&m->rdata, &b))
        return 0;
    *beat = b.beat;
    *last = b.last;
    *known = b.known;
    return 1;
}

static void expect_result(model_t *m, const cap_sector_t *cs, int k, int forced);

int kkp_model_exp_read_info(void *model, long long *sector, int *budget, int *passes)
{
    model_t *m = (model_t *)model;
    const expect_t *head = (const expect_t *)queue_head(&m->stat);
    const cap_sector_t *cs;

    if (!head || !head->ready)
        return 0;
    *sector = head->sector;
    *budget = 0;
    *passes = 0;
    cs = head->sector < 0 ? NULL : (const cap_sector_t *)queue_at(&m->cap_sector,
                                                                   (size_t)head->sector);
    if (cs && cs->it) {
        *budget = cs->budget;
        *passes = cs->displaced ? 0 : cs->it->passes;
    }
    return 1;
}

int kkp_model_exp_choose(void *model, int count, int forced)
{
    model_t *m = (model_t *)model;
    const expect_t *head = (const expect_t *)queue_head(&m->stat);
    const cap_sector_t *cs;

    if (head && !head->ready && head->sector >= 0) {
        cs = (const cap_sector_t *)queue_at(&m->cap_sector, (size_t)head->sector);
        if (cs && cs->hold && count == 0)
            return kkp_model_avg_final(m, head->sector, count, forced);
    }
    if (!head || !head->ready)
        return 0;
    cs = head->sector < 0 ? NULL : (const cap_sector_t *)queue_at(&m->cap_sector,
                                                                   (size_t)head->sector);
    if (cs && cs->displaced)
        return count == 0 && !forced ? 1 : -1;
    if (cs && (cs->keep || cs->avg))
        return kkp_model_avg_final(m, head->sector, count, forced);
    if (!cs || !cs->it)
        return count == 0 && !forced ? 1 : -1;
    if (count < 0 || count > cs->it->passes)
        return -1;
    if ((cs->flags & (1 << KKP_F_SYNCFAIL) || cs->overrun) && (count != 0 || forced))
        return -1;
    expect_result(m, cs, count, forced);
    return 1;
}

/* Status word of a sector released as an overrun sector */
static long long overrun_word(const cap_sector_t *cs)
{
    return ((long long)KKP_ST_READ << 60) | (1ll << (48 + KKP_F_OVERRUN)) | (long long)cs->lba;
}

int kkp_model_overrun(void *model, long long sector)
{
    model_t *m = (model_t *)model;
    cap_sector_t *cs;

    if (sector < 0 || (size_t)sector >= queue_seq(&m->cap_sector))
        return fail(m, "capture sector %lld does not exist", sector);
    cs = (cap_sector_t *)queue_at(&m->cap_sector, (size_t)sector);
    if (cs->keep || cs->avg)
        return fail(m, "capture sector %lld is a keep or avg sector", sector);
    if (!queue_at(&m->stat, cs->stat_seq) || !queue_at(&m->rdata, cs->beat_seq))
        return fail(m, "the status or beats of capture sector %lld were taken", sector);
    if (cs->displaced)
        return 1;
    cs->displaced = 1;
    if (((const expect_t *)queue_at(&m->stat, cs->stat_seq))->ready)
        fill_result(m, cs, overrun_word(cs), NULL);
    return 1;
}

/* Global iterations of capture sector n: 1 with it set, 0 while the sector is
 * not captured, -1 for a sector that does not exist */
static int it_sector_of(model_t *m, long long sector, const it_sector_t **it)
{
    const cap_sector_t *cs;

    *it = NULL;
    if (sector < 0 || (size_t)sector >= queue_seq(&m->cap_sector))
        return -1;
    cs = (const cap_sector_t *)queue_at(&m->cap_sector, (size_t)sector);
    if (!cs || !cs->it)
        return 0;
    *it = cs->it;
    return 1;
}

int kkp_model_it_info(void *model, long long sector, int *passes, int *frags)
{
    const it_sector_t *it;
    int rc = it_sector_of((model_t *)model, sector, &it);

    if (rc != 1)
        return rc;
    *passes = it->passes > 0 ? it->passes - 1 : 0;
    *frags = it->frags;
    return 1;
}

/* Captured sector with detector pass p of fragment frag, or NULL */
static const it_sector_t *it_pass_of(model_t *m, long long sector, int pass, int frag)
{
    const it_sector_t *it;

    if (it_sector_of(m, sector, &it) != 1 || pass < 1 || pass > it->passes || frag < 0 ||
        frag >= it->frags || !it->it_llr[pass][frag] || !it->it_prior[pass][frag])
        return NULL;
    return it;
}

int kkp_model_it_llr(void *model, long long sector, int pass, int frag, int start,
                     unsigned int *rec)
{
    const it_sector_t *it = it_pass_of((model_t *)model, sector, pass, frag);
    const it_frag_t *f;
    int k;

    rec[0] = 0;
    rec[1] = 0;
    if (!it)
        return -1;
    f = &it->frag[frag];
    for (k = 0; k < 8 && start + k < f->len; k++) {
        unsigned int value = (unsigned int)it->it_llr[pass][frag][start + k] & 0x3Fu;
        int bit = 6 * k;

        rec[bit / 32] |= value << (bit % 32);
        if (bit % 32 > 26)
            rec[bit / 32 + 1] |= value >> (32 - bit % 32);
    }
    return f->len;
}

int kkp_model_it_in(void *model, long long sector, int pass, int frag, int start,
                    unsigned int *rec)
{
    const it_sector_t *it = it_pass_of((model_t *)model, sector, pass, frag);
    const it_frag_t *f;
    int k;

    for (k = 0; k < 4; k++)
        rec[k] = 0;
    if (!it)
        return -1;
    f = &it->frag[frag];
    for (k = 0; k < 8 && start + k < f->len; k++) {
        unsigned int value = ((unsigned int)f->smp[start + k] & 0xFFu) |
                             ((unsigned int)(f->era[start + k] != 0) << 8) |
                             (((unsigned int)it->it_prior[pass][frag][start + k] & 0x3Fu) << 9);

        rec[k / 2] |= value << (16 * (k % 2));
    }
    return f->len;
}

int kkp_model_it_tgt(void *model, long long sector)
{
    const it_sector_t *it;

    if (it_sector_of((model_t *)model, sector, &it) != 1)
        return -1;
    return (it->tgt[0] & 0xFF) | ((it->tgt[1] & 0xFF) << 8) | ((it->tgt[2] & 0xFF) << 16);
}

int kkp_model_exp_nrz(void *model, int *data, int *pcomp)
{
    model_t *m = (model_t *)model;
    nrz_t n;

    if (!queue_pop(&m->nrz, &n))
        return 0;
    *data = n.data;
    *pcomp = n.pcomp;
    return 1;
}

int kkp_model_exp_nrz_frag(void *model, int *frag, int *cut)
{
    model_t *m = (model_t *)model;
    const nrz_t *n = (const nrz_t *)queue_head(&m->nrz);

    if (!n)
        return 0;
    *frag = n->frag;
    *cut = n->cut;
    return 1;
}

void kkp_model_nrz_seen(void *model, int frag, int data, int pcomp)
{
    kkp_medium_word(((model_t *)model)->medium, frag, data, pcomp);
}

long long kkp_model_played(void *model)
{
    return ((model_t *)model)->played;
}

long long kkp_model_medium_reads(void *model)
{
    return ((model_t *)model)->medium_reads;
}

int kkp_model_wdata_held(void *model)
{
    return ((model_t *)model)->wdata_held;
}

int kkp_model_exp_servo(void *model, long long *word, long long *mask)
{
    model_t *m = (model_t *)model;
    expect_t e;

    if (!queue_pop(&m->servo, &e))
        return 0;
    *word = e.word;
    *mask = e.mask;
    return 1;
}

int kkp_model_exp_servo_last(void *model, long long *word, long long *mask, int *last)
{
    model_t *m = (model_t *)model;
    expect_t e;

    if (!queue_pop(&m->servo, &e))
        return 0;
    *word = e.word;
    *mask = e.mask;
    *last = e.last;
    return 1;
}

int kkp_model_servo_wedge(void *model, int *found, long long *named_cycle, long long *due_cycle,
                          int *wedge, int *track, double *pos)
{
    model_t *m = (model_t *)model;
    kkp_sv_result_t r;

    if (!queue_pop(&m->servo_info, &r))
        return 0;
    *found = r.found;
    *named_cycle = r.named_cycle;
    *due_cycle = r.due_cycle;
    *wedge = r.wedge;
    *track = r.track;
    *pos = r.pos;
    return 1;
}

int kkp_model_servo_rro(void *model, int *outcome, long long *named_cycle, long long *due_cycle,
                        int *wedge, int *recorded, int *rro_read, int *rro_write)
{
    model_t *m = (model_t *)model;
    kkp_sv_result_t r;

    if (!queue_pop(&m->servo_rro, &r))
        return 0;
    *outcome = r.rro_outcome;
    *named_cycle = r.rro_named_cycle;
    *due_cycle = r.rro_due_cycle;
    *wedge = r.wedge;
    *recorded = r.recorded;
    *rro_read = r.rro_read;
    *rro_write = r.rro_write;
    return 1;
}

int kkp_model_exp_stream(void *model, int stream, unsigned int *rec)
{
    model_t *m = (model_t *)model;
    record_t r;

    memset(rec, 0, 64 * sizeof *rec);
    if (stream < 0 || stream > KKP_STREAM_SD)
        return -1;
    if (!queue_pop(&m->stream[stream], &r))
        return 0;
    memcpy(rec, r.word, sizeof r.word);
    return 1;
}

void kkp_model_watch(void *model, int streams)
{
    ((model_t *)model)->watch = streams;
}

/* ---------------------------------------------------------------------------
 * Stream records
 * ------------------------------------------------------------------------- */
typedef struct {
    record_t rec;
    int      at;
} packer_t;

static void put(packer_t *p, long long value, int width)
{
    int k;

    for (k = 0; k < width; k++, p->at++)
        if ((value >> k) & 1)
            p->rec.word[p->at / 32] |= 1u << (p->at % 32);
}

static void record_streams(model_t *m)
{
    const rd_fe_t *fe = rd_fe(m->rd);
    const rd_bd_t *bd = rd_bd(m->rd);
    const rd_eq_t *eq = rd_eq(m->rd);
    const rd_ld_t *ld = rd_ld(m->rd);
    const rd_pk_t *pk = rd_pk(m->rd);
    const rd_sm_t *sm = rd_sm(m->rd);
    const rd_sd_t *sd = rd_sd(m->rd);
    int lanes = m->lanes;
    int readers = m->readers;
    packer_t p;
    int r;
    int l;
    int j;

    if ((m->watch >> KKP_STREAM_FE) & 1 && fe->in_frag) {
        memset(&p, 0, sizeof p);
        put(&p, fe->vld, 1);
        for (r = 0; r < readers; r++)
            for (l = 0; l < lanes; l++)
                put(&p, fe->smp[r][l], 10);
        for (r = 0; r < readers; r++)
            for (l = 0; l < lanes; l++)
                put(&p, fe->era[r][l], 1);
        put(&p, fe->sof, 1);
        put(&p, fe->sof_cmd, 1);
        put(&p, fe->eof, 1);
        queue_push(&m->stream[KKP_STREAM_FE], &p.rec);
    }
    if ((m->watch >> KKP_STREAM_BD) & 1 && (bd->cnt || bd->sof || bd->eof)) {
        memset(&p, 0, sizeof p);
        put(&p, bd->cnt, 4);
        for (r = 0; r < readers; r++)
            for (l = 0; l < lanes; l++)
                put(&p, l < bd->cnt ? bd->smp[r][l] : 0, 10);
        for (l = 0; l < lanes; l++)
            put(&p, l < bd->cnt ? bd->era[l] : 0, 1);
        put(&p, bd->sof, 1);
        put(&p, bd->sof_cmd, 1);
        put(&p, bd->eof, 1);
        queue_push(&m->stream[KKP_STREAM_BD], &p.rec);
    }
    if ((m->watch >> KKP_STREAM_EQ) & 1 && (eq->cnt || eq->sof || eq->eof)) {
        memset(&p, 0, sizeof p);
        put(&p, eq->cnt, 4);
        for (l = 0; l < lanes; l++)
            put(&p, l < eq->cnt ? eq->smp[l] : 0, 8);
        for (l = 0; l < lanes; l++)
            put(&p, l < eq->cnt ? eq->era[l] : 0, 1);
        put(&p, eq->sof, 1);
        put(&p, eq->sof_cmd, 1);
        put(&p, eq->eof, 1);
        for (j = 0; j < 3; j++)
            put(&p, eq->tgt[j], 8);
        queue_push(&m->stream[KKP_STREAM_EQ], &p.rec);
    }
    if ((m->watch >> KKP_STREAM_LD) & 1 && (ld->cnt || ld->sof || ld->eof)) {
        memset(&p, 0, sizeof p);
        put(&p, ld->cnt, 4);
        for (l = 0; l < lanes; l++)
            put(&p, l < ld->cnt ? ld->smp[l] : 0, 8);
        for (l = 0; l < lanes; l++)
            put(&p, l < ld->cnt ? ld->dec[l] : 0, 1);
        for (l = 0; l < lanes; l++)
            put(&p, l < ld->cnt ? ld->ideal[l] : 0, 8);
        for (l = 0; l < lanes; l++)
            for (j = 0; j < 3; j++)
                put(&p, l < ld->cnt ? ld->yg[l][j] : 0, 16);
        for (l = 0; l < lanes; l++)
            put(&p, l < ld->cnt ? ld->era[l] : 0, 1);
        put(&p, ld->sof, 1);
        put(&p, ld->sof_cmd, 1);
        put(&p, ld->eof, 1);
        queue_push(&m->stream[KKP_STREAM_LD], &p.rec);
    }
    if ((m->watch >> KKP_STREAM_PK) & 1 && pk->vld) {
        memset(&p, 0, sizeof p);
        put(&p, pk->vld, 1);
        put(&p, pk->cnt, 4);
        for (l = 0; l < lanes; l++)
            put(&p, l < pk->cnt ? pk->smp[l] : 0, 8);
        for (l = 0; l < lanes; l++)
            put(&p, l < pk->cnt ? pk->dec[l] : 0, 1);
        for (l = 0; l < lanes; l++)
            put(&p, l < pk->cnt ? pk->era[l] : 0, 1);
        put(&p, pk->sof, 1);
        put(&p, pk->sof_cmd, 1);
        put(&p, pk->eof, 1);
        queue_push(&m->stream[KKP_STREAM_PK], &p.rec);
    }
    if ((m->watch >> KKP_STREAM_SD) & 1 && sd->vld) {
        memset(&p, 0, sizeof p);
        put(&p, sd->vld, 1);
        put(&p, sd->cnt, 4);
        for (l = 0; l < lanes; l++)
            put(&p, l < sd->cnt ? sd->llr[l] : 0, 6);
        put(&p, sd->sof, 1);
        put(&p, sd->eof, 1);
        queue_push(&m->stream[KKP_STREAM_SD], &p.rec);
    }
    if ((m->watch >> KKP_STREAM_SM) & 1 && (sm->pre || sm->track || sm->align || sm->fail)) {
        memset(&p, 0, sizeof p);
        put(&p, sm->pre, 1);
        put(&p, sm->track, 1);
        put(&p, sm->align, 1);
        put(&p, sm->align_idx, 16);
        put(&p, sm->align_rec, 1);
        put(&p, sm->fail, 1);
        queue_push(&m->stream[KKP_STREAM_SM], &p.rec);
    }
}

/* ---------------------------------------------------------------------------
 * Time line
 * ------------------------------------------------------------------------- */
static void add_frag(session_t *s, double start, int bits, double gate_on, double gate_off)
{
    frag_t *f;

    s->frag = (frag_t *)realloc(s->frag, (size_t)(s->frags + 1) * sizeof *s->frag);
    f = &s->frag[s->frags++];
    f->start = start;
    f->bits = bits;
    f->gate_on = gate_on;
    f->gate_off = gate_off;
    f->write_words = bits / 8;
}

static void add_transitions(session_t *s, const kkp_chan_cfg_t *cfg, kkp_rng_t *rng,
                            const uint8_t *nrz, const uint8_t *code, int bits, double start)
{
    int level = 0;
    int n;

    s->trans = (kkp_trans_t *)realloc(s->trans, (size_t)(s->trans_count + bits + 1) * sizeof *s->trans);
    for (n = 0; n < bits; n++) {
        if (nrz[n] != level) {
            kkp_trans_t *tr = &s->trans[s->trans_count++];
            double jitter = cfg->noise ? cfg->jitter * kkp_rng_gauss(rng) : 0.0;

            tr->pos = start + n + jitter - cfg->pcshift * code[n];
            tr->amp = nrz[n] ? 1.0 : -1.0;
            level = nrz[n];
        }
    }
}

static int cmp_trans(const void *x, const void *y)
{
    double a = ((const kkp_trans_t *)x)->pos;
    double b = ((const kkp_trans_t *)y)->pos;

    return (a > b) - (a < b);
}

/* A wedge between two fragments, from the fall of the gate before it. It is
 * stretched to hold a whole servo wedge when the script has one left to play.
 * Returns the medium it takes from the end of the fragment before. */
static double servo_window(model_t *m, const session_t *s, double from)
{
    const kkp_chan_cfg_t *cfg = &s->cmd->chan;
    double span = cfg->wedge;
    double need = kkp_sv_span_bits(m->sv, cfg, s->cmd->ratio);

    if (kkp_sv_next(m->sv) >= 0 && need > span)
        span = need;
    kkp_sv_window_add(m->sv, from, from + span - cfg->lag - cfg->lead);
    return span;
}

/* Lay out a command's fragments from position 0 and record a read's track */
static void session_start(model_t *m, const command_t *c)
{
    static uint64_t beats[KKP_BEATS];
    static uint8_t info[KKP_INFO_BITS];
    static uint8_t cw[KKP_CW_BITS];
    static uint8_t frame[KKP_FRAG_MAX];
    static uint8_t code[KKP_FRAG_MAX];
    session_t *s = &m->session;
    const kkp_chan_cfg_t *cfg = &c->chan;
    double at = 0.0;
    double stop_end = 0.0;
    double fraction;
    double per_step;
    double first_pos;
    int played = 0;
    int sector;

    session_clear(s);
    s->active = 1;
    s->copy = *c;
    s->cmd = &s->copy;
    c = s->cmd;
    m->active_regs = c->regs;
    s->advance = c->ratio * (1.0 + cfg->offset);
    s->pos = -cfg->idle - kkp_rng_uniform(&m->rng);
    s->level[0] = s->level[1] = -1.0;
    m->last_ratio = c->ratio;
    fraction = -cfg->idle - s->pos;
    per_step = m->lanes * s->advance;

    /* position of the command's first step, as placed at the end for take */
    first_pos = s->pos;
    if (c->take > 0)
        first_pos = -cfg->lead - (c->take - 1) * per_step +
                    fraction * (per_step < 1.0 ? per_step : 1.0);

    if (c->kind == CMD_SERVO) {
        s->servo_lead = 32;
        s->advance = 0.0;
        s->end = 0.0;
        return;
    }
    kkp_sv_windows_clear(m->sv);

    for (sector = 0; sector < c->count; sector++) {
        int splitting = c->split && sector == c->split_sector;
        int split = splitting ? c->split_bytes : 0;
        int frag;

        if (split < KKP_SPLIT_MIN && splitting)
            split = KKP_SPLIT_MIN;
        if (split > KKP_SPLIT_MAX)
            split = KKP_SPLIT_MAX;

        if (c->kind == CMD_READ) {
            uint32_t lba = (uint32_t)(c->lba + (uint64_t)sector);

            kkp_user_data(c->data_seed, lba, beats);
            kkp_info_bits(beats, lba, info);
            kkp_code_encode(&m->code, info, cw);
        } else {
            memset(cw, 0, sizeof cw);
        }

        for (frag = 0; frag < kkp_frag_count(split); frag++) {
            int bits = kkp_frame(cw, split, frag, frame);
            const impair_t *drop = impair_of(c, sector, frag, 1);
            const impair_t *asp = impair_of(c, sector, frag, 0);
            const impair_t *burst = impair_of(c, sector, frag, IMPAIR_BURST);
            double gate_off = at + bits + cfg->lag;
            double moved = 0.0;
            int move = drop && drop->drop_at < bits && drop->next > 0;
            int first_trans = s->trans_count;

            if (drop && drop->drop_at < bits)
                gate_off = at + drop->drop_at;
            if (c->stop >= 0 && played++ >= c->stop) {
                at += bits + (frag == 0 && kkp_frag_count(split) == 2 ? cfg->wedge : cfg->gap);
                continue;
            }
            stop_end = gate_off;
            add_frag(s, at, bits, at - cfg->lead, gate_off);
            if (c->kind == CMD_READ) {
                uint32_t lba = (uint32_t)(c->lba + (uint64_t)sector);

                /* a fragment the block wrote is read back as it wrote it */
                if (kkp_medium_find(m->medium, lba, frag, frame, code) == bits)
                    m->medium_reads++;
                else
                    kkp_precomp(frame, bits, m->precomp_table, code);
                add_transitions(s, cfg, &m->rng, frame, code, bits, at);
            }

            /* The rest of the track moves up, so that the next gate rises
             * drop->next steps after the first step with this gate low. The
             * cut frame is recorded up to its fall and brought back to the
             * level it started from, which a perpendicular medium would
             * otherwise keep as an offset. A wedge that would follow it is
             * left out. */
            if (move) {
                double fall = ceil((gate_off - first_pos) / per_step);
                int k;
                int kept = first_trans;

                moved = first_pos + (fall + drop->next - 0.5) * per_step;
                for (k = first_trans; k < s->trans_count; k++)
                    if (s->trans[k].pos < gate_off)
                        s->trans[kept++] = s->trans[k];
                s->trans_count = kept;
                if ((kept - first_trans) % 2 == 1) {
                    s->trans[kept].pos = gate_off;
                    s->trans[kept].amp = -1.0;
                    s->trans_count++;
                }
            }
            if (asp) {
                s->asp = (kkp_asperity_t *)realloc(s->asp, (size_t)(s->asps + 1) * sizeof *s->asp);
                s->asp[s->asps] = asp->asp;
                s->asp[s->asps].start += at;
                s->asps++;
            }
            if (burst && c->kind == CMD_READ) {
                kkp_chan_cfg_t noisy = *cfg;
                double base = kkp_chan_sigma(cfg, c->ratio, 0);
                double high;

                noisy.snr_db = burst->burst_snr;
                noisy.snr2_db = burst->burst_snr;
                high = kkp_chan_sigma(&noisy, c->ratio, 0);
                s->burst = (kkp_asperity_t *)realloc(s->burst, (size_t)(s->bursts + 1) *
                                                                   sizeof *s->burst);
                s->burst[s->bursts] = burst->asp;
                s->burst[s->bursts].start += at;
                s->burst[s->bursts].amplitude = high > base ? sqrt(high * high - base * base) : 0.0;
                s->bursts++;
            }
            if (move)
                at = moved + cfg->lead;
            else if (frag == 0 && kkp_frag_count(split) == 2)
                at += bits + servo_window(m, s, at + bits + cfg->lag);
            else if (cfg->wedge_every > 0 && (sector + 1) % cfg->wedge_every == 0 &&
                     sector + 1 < c->count)
                at += bits + servo_window(m, s, at + bits + cfg->lag);
            else
                at += bits + cfg->gap;
        }
    }
    /* an illegal split beyond the count still takes its extra fragment */
    if (c->split && c->split_sector >= c->count) {
        int bits = kkp_frame(cw, 0, 0, frame);

        add_frag(s, at, bits, at - cfg->lead, at + bits + cfg->lag);
        if (c->kind == CMD_READ) {
            kkp_precomp(frame, bits, m->precomp_table, code);
            add_transitions(s, cfg, &m->rng, frame, code, bits, at);
        }
        at += bits + cfg->gap;
    }
    if (s->trans_count > 0)
        qsort(s->trans, (size_t)s->trans_count, sizeof *s->trans, cmp_trans);

    /* Start so that the first gate plays in the step take - 1 after this one.
     * The random fraction is kept below one step, so that cycle is exact. */
    if (c->take > 0 && s->frags > 0)
        s->pos = s->frag[0].gate_on - (c->take - 1) * per_step +
                 fraction * (per_step < 1.0 ? per_step : 1.0);
    s->end = at + cfg->lag;
    if (c->stop >= 0)
        s->end = stop_end;
}

static int in_gate(const session_t *s, double pos, int *frag)
{
    int k;

    for (k = 0; k < s->frags; k++) {
        if (pos >= s->frag[k].gate_on && pos < s->frag[k].gate_off) {
            *frag = k;
            return 1;
        }
    }
    return 0;
}

static int current_frag(const session_t *s, double pos)
{
    int k;
    int found = 0;

    for (k = 0; k < s->frags; k++)
        if (s->frag[k].gate_on <= pos)
            found = k;
    return found;
}

/* Change to the readback when every preamble plays its fundamental alone.
 * The jitter of the preamble's own transitions stays in the readback. */
static double pre_fundamental(const session_t *s, const kkp_chan_cfg_t *cfg, double pos)
{
    double change = 0.0;
    int k;

    for (k = 0; k < s->frags; k++)
        change += kkp_chan_pre_change(cfg, pos - s->frag[k].start);
    return change;
}

/* ---------------------------------------------------------------------------
 * Sector outcome
 * ------------------------------------------------------------------------- */
/* A sector's status word and its 512 beats, zero beats when there are none */
static void fill_result(model_t *m, const cap_sector_t *cs, long long word,
                        const uint64_t *beats)
{
    expect_t *e = (expect_t *)queue_at(&m->stat, cs->stat_seq);
    int b;

    if (e) {
        e->word = word;
        e->mask = MASK_ALL;
        e->ready = 1;
    }
    for (b = 0; b < KKP_BEATS; b++) {
        beat_t *beat = (beat_t *)queue_at(&m->rdata, cs->beat_seq + (size_t)b);

        if (!beat)
            continue;
        beat->beat = beats ? (long long)beats[b] : 0;
        beat->last = b == KKP_BEATS - 1;
        beat->known = 1;
        beat->ready = 1;
    }
}

/* Result k of a sector goes to its status word and its 512 beats */
static void expect_result(model_t *m, const cap_sector_t *cs, int k, int forced)
{
    if (cs->displaced)
        fill_result(m, cs, overrun_word(cs), NULL);
    else
        fill_result(m, cs, it_word(cs->it, k, forced), cs->it->res[k].beat);
}

/* The sector's global-iteration loop runs once its capture is complete, and
 * the result of the unforced run is expected until the testbench picks the
 * count the block reports. */
static void finalize(model_t *m, cap_sector_t *cs)
{
    it_sector_t *it = (it_sector_t *)calloc(1, sizeof *it);
    int f;

    it->lba = cs->lba;
    it->budget = cs->budget;
    it->iters = cs->iters;
    it->flags = cs->flags;
    it->frags = cs->frags;
    for (f = 0; f < cs->frags; f++) {
        cap_frag_t *fr = (cap_frag_t *)queue_at(&m->cap_frag, (size_t)cs->frag_seq[f]);

        if (!fr)
            continue;
        it->frag[f].bits = fr->bits;
        it->frag[f].first = fr->first;
        it->frag[f].align = fr->align;
        it->frag[f].len = fr->stored;
        it->frag[f].smp = fr->smp;
        it->frag[f].era = fr->era;
        fr->smp = NULL;
        fr->era = NULL;
        if (f == 0) {
            memcpy(it->tgt, fr->tgt, sizeof it->tgt);
            memcpy(it->np, fr->np, sizeof it->np);
        }
    }
    /* An overrun sector passes the read chain up to the sector buffer, which
     * drops it, so none of its capture flags are reported. */
    if (!cs->overrun && !(cs->flags & (1 << KKP_F_SYNCFAIL)) && cs->avg) {
        cs->hold = it;
        avg_progress(m);
        return;
    }
    cs->it = it;
    if (cs->overrun) {
        it->res = (it_result_t *)calloc(1, sizeof *it->res);
        it->passes = 0;
        it->res[0].word = overrun_word(cs);
    } else if (cs->flags & (1 << KKP_F_SYNCFAIL)) {
        it->res = (it_result_t *)calloc(1, sizeof *it->res);
        it->passes = 0;
        it->res[0].word = ((long long)KKP_ST_READ << 60) | ((long long)cs->flags << 48) |
                          (long long)cs->lba;
    } else {
        it_run(&m->code, it, cs->llr);
    }
    expect_result(m, cs, it->passes, 0);
    if (it->passes == 0) {
        cs->final_known = 1;
        cs->final_count = 0;
        cs->final_forced = 0;
    }

    /* a keep sector's streaming LLRs are what the staging region holds */
    if (!cs->keep) {
        free(cs->llr);
        cs->llr = NULL;
    }
    avg_progress(m);
}

static void frag_check(model_t *m, cap_frag_t *f)
{
    cap_sector_t *cs;

    if (f->done || !f->sd_done || !f->outcome)
        return;
    f->done = 1;
    if (f->sector < 0 || !(cs = (cap_sector_t *)queue_at(&m->cap_sector, (size_t)f->sector)))
        return;
    if (f->outcome == 2)
        cs->flags |= 1 << KKP_F_SYNCFAIL;
    if (f->outcome == 1)
        cs->aligned++;
    if (f->outcome == 1 && f->recovered)
        cs->flags |= 1 << KKP_F_RECOVERED;
    if (f->outcome == 1 && !f->placed_last)
        cs->flags |= 1 << KKP_F_TRUNCATED;
    if (cs->complete < 2)
        cs->frag_seq[cs->complete] =
            (long long)(f - (cap_frag_t *)m->cap_frag.data) - (long long)m->cap_frag.head +
            (long long)m->cap_frag.popped;
    if (++cs->complete == cs->frags)
        finalize(m, cs);
}

static void capture_cycle(model_t *m)
{
    const rd_sm_t *sm = rd_sm(m->rd);
    const rd_sd_t *sd = rd_sd(m->rd);
    const rd_eq_t *eq = rd_eq(m->rd);
    const rd_pk_t *pk = rd_pk(m->rd);
    cap_frag_t *f;
    int k;

    /* packed bauds of each fragment, up to its cap, for the iterative detector */
    if (pk->vld && (pk->sof || m->pk_open)) {
        m->pk_open = !pk->eof;
        if (pk->sof) {
            m->pk_frag++;
            m->pk_baud = 0;
        }
        f = (cap_frag_t *)queue_at(&m->cap_frag, m->pk_frag - 1);
        if (f && f->sector >= 0) {
            int cap = f->bits + IT_CAP_EXTRA;

            if (pk->sof) {
                for (k = 0; k < 3; k++)
                    f->tgt[k] = eq->tgt[k];
                memcpy(f->np, m->active_regs.np, sizeof f->np);
                free(f->smp);
                free(f->era);
                f->smp = (int8_t *)calloc((size_t)cap, 1);
                f->era = (uint8_t *)calloc((size_t)cap, 1);
                f->stored = 0;
            }
            for (k = 0; k < pk->cnt && f->smp; k++, m->pk_baud++) {
                if (m->pk_baud >= cap)
                    continue;
                f->smp[m->pk_baud] = (int8_t)pk->smp[k];
                f->era[m->pk_baud] = (uint8_t)pk->era[k];
                f->stored = (int)m->pk_baud + 1;
            }
        }
    }

    if (eq->mse_vld) {
        f = (cap_frag_t *)queue_at(&m->cap_frag, m->mse_frag++);
        if (f) {
            f->mse = eq->mse;
            f->mse_known = 1;
        }
    }
    if (sm->align || sm->fail) {
        f = (cap_frag_t *)queue_at(&m->cap_frag, m->sm_frag++);
        if (f) {
            f->outcome = sm->align ? 1 : 2;
            f->align = sm->align_idx;
            f->recovered = sm->align_rec;
            frag_check(m, f);
        }
    }
    if (!sd->vld)
        return;
    if (sd->sof) {
        m->sd_frag++;
        m->sd_baud = 0;
    }
    f = m->sd_frag ? (cap_frag_t *)queue_at(&m->cap_frag, m->sd_frag - 1) : NULL;
    if (!f)
        return;
    for (k = 0; k < sd->cnt; k++, m->sd_baud++) {
        cap_sector_t *cs;
        long long d = m->sd_baud - f->align;
        long long q;

        if (f->outcome != 1 || f->sector < 0)
            continue;
        if (d < 0 || (d >= KKP_SM2_GAP && d < KKP_SM2_GAP + KKP_MARK_BITS) ||
            d >= f->bits + KKP_MARK_BITS)
            continue;
        q = f->first + (d < KKP_SM2_GAP ? d : d - KKP_MARK_BITS);
        cs = (cap_sector_t *)queue_at(&m->cap_sector, (size_t)f->sector);
        if (cs && cs->llr && q >= 0 && q < KKP_CW_BITS)
            cs->llr[q] = (int8_t)sd->llr[k];
        if (d == f->bits + KKP_MARK_BITS - 1)
            f->placed_last = 1;
    }
    if (sd->eof) {
        f->sd_done = 1;
        frag_check(m, f);
    }
}

/* The control unit registers rd_gate once, so the chain sees each cycle's
 * samples with the gate of the cycle before. */
static void read_chain(model_t *m, const unsigned int *adc, int gate, int first)
{
    int samples[RD_READERS][RD_LANES];
    int r;
    int l;

    memset(samples, 0, sizeof samples);
    for (r = 0; r < m->readers; r++) {
        for (l = 0; l < m->lanes; l++) {
            int index = r * m->lanes + l;
            int value = (int)((adc[index / 4] >> (8 * (index % 4))) & 0xFFu);

            samples[r][l] = value >= 128 ? value - 256 : value;
        }
    }
    rd_cycle(m->rd, &m->active_regs, samples, m->gate_before, m->frag_before);
    m->gate_before = gate;
    m->frag_before = first;
    record_streams(m);
    capture_cycle(m);
}

int kkp_model_step(void *model, int accepted, unsigned int *adc, int *gates)
{
    model_t *m = (model_t *)model;
    session_t *s = &m->session;
    int words = (m->readers * m->lanes * 8 + 31) / 32;
    int lane;
    int reader;
    int frag;
    double ratio;

    memset(adc, 0, (size_t)words * sizeof *adc);
    *gates = 0;
    m->cycle++;

    while (!s->active && m->played < m->commands && m->command[m->played].kind == CMD_SERVO &&
           kkp_sv_served(m->sv, m->played))
        m->played++;
    if (!s->active && m->played < m->commands && accepted > m->played)
        session_start(m, &m->command[m->played]);

    /* a wedge window of a read or write plays the next servo command taken */
    if (s->active && s->cmd->kind != CMD_SERVO && !kkp_sv_playing(m->sv) &&
        kkp_sv_next(m->sv) >= 0 && accepted > kkp_sv_next(m->sv) &&
        kkp_sv_window_enter(m->sv, s->pos, s->advance, m->lanes))
        kkp_sv_start(m->sv, &s->cmd->chan, s->cmd->ratio, m->cycle);
    if (s->active && s->cmd->kind == CMD_SERVO && s->servo_lead > 0 && --s->servo_lead == 0)
        kkp_sv_start(m->sv, &s->cmd->chan, s->cmd->ratio, m->cycle);

    ratio = s->active ? s->cmd->ratio : m->last_ratio;
    for (reader = 0; reader < MAX_READERS; reader++)
        for (lane = 0; lane < MAX_LANES; lane++)
            m->true_pos[reader][lane] = -1.0e9;

    for (lane = 0; lane < m->lanes; lane++) {
        const kkp_chan_cfg_t *cfg = s->active ? &s->cmd->chan : &m->chan;

        for (reader = 0; reader < m->readers; reader++) {
            double volts = cfg->dc;
            int value;

            if (kkp_sv_playing(m->sv)) {
                volts += kkp_sv_volts(m->sv, reader, lane);
            } else if (s->active && s->cmd->kind == CMD_READ) {
                double pos = s->pos + lane * s->advance - (reader ? cfg->skew : 0.0);
                double signal = kkp_chan_signal(cfg, s->trans, s->trans_count,
                                                &s->first[reader], &s->level[reader], pos);
                int k;

                if (cfg->pre_fund)
                    signal += pre_fundamental(s, cfg, pos);
                volts += signal + cfg->asym * signal * signal / cfg->amp;
                for (k = 0; k < s->asps; k++)
                    volts += kkp_chan_asperity(&s->asp[k], pos);
                for (k = 0; k < s->bursts; k++)
                    if (pos >= s->burst[k].start && pos < s->burst[k].start + s->burst[k].length)
                        volts += s->burst[k].amplitude * kkp_rng_gauss(&m->rng);
                if (s->frags > 0)
                    m->true_pos[reader][lane] = pos - s->frag[current_frag(s, s->pos)].start;
            }
            volts += kkp_chan_sigma(cfg, ratio, reader) * kkp_rng_gauss(&m->rng);
            value = kkp_chan_adc(volts) & 0xFF;
            adc[(reader * m->lanes + lane) / 4] |= (unsigned int)value
                                                   << (8 * ((reader * m->lanes + lane) % 4));
        }
    }

    if (kkp_sv_playing(m->sv)) {
        int smp[MAX_LANES];
        kkp_sv_result_t res;

        if (kkp_sv_gate(m->sv))
            *gates |= KKP_GATE_SERVO;
        for (lane = 0; lane < m->lanes; lane++) {
            int value = (int)((adc[lane / 4] >> (8 * (lane % 4))) & 0xFFu);

            smp[lane] = value >= 128 ? value - 256 : value;
        }
        if (kkp_sv_capture(m->sv, smp, m->cycle, &res)) {
            expect_t e;

            memset(&e, 0, sizeof e);
            e.word = (long long)res.word;
            e.mask = (long long)res.mask;
            e.ready = 1;
            e.last = !res.rro;
            queue_push(&m->servo, &e);
            queue_push(&m->servo_info, &res);
            if (res.rro) {
                e.word = (long long)res.rro_word;
                e.last = 1;
                queue_push(&m->servo, &e);
                queue_push(&m->servo_rro, &res);
            }
        }
    }

    if (!s->active) {
        read_chain(m, adc, 0, 0);
        return m->played < m->commands;
    }

    if (s->cmd->kind == CMD_SERVO) {
        if (s->servo_lead == 0 && !kkp_sv_playing(m->sv)) {
            s->active = 0;
            m->played++;
        }
        read_chain(m, adc, 0, 0);
        return 1;
    }

    if (in_gate(s, s->pos, &frag)) {
        if (s->cmd->kind == CMD_READ) {
            *gates |= KKP_GATE_RD;
            read_chain(m, adc, 1, frag == 0);
        } else {
            const frag_t *f = &s->frag[frag];
            double last = s->pos + (m->lanes - 1) * s->advance;
            int due = (int)floor((last - f->start) / 8.0) + 1;

            *gates |= KKP_GATE_WR;
            avg_mark_write(m, s->cmd->index, frag);
            if (due > f->write_words)
                due = f->write_words;
            if (f->start <= last && due > s->words_taken) {
                *gates |= KKP_GATE_NRZ;
                s->words_taken++;
            }
        }
    } else if (s->cmd->kind == CMD_WRITE) {
        s->words_taken = 0;
    }
    if (!(*gates & KKP_GATE_RD))
        read_chain(m, adc, 0, 0);

    s->pos += m->lanes * s->advance;
    if (s->pos > s->end) {
        s->active = 0;
        m->played++;
    }
    return 1;
}

const rd_chain_t *kkp_model_chain(void *model)
{
    return ((model_t *)model)->rd;
}

long long kkp_model_cycle(void *model)
{
    return ((model_t *)model)->cycle;
}

double kkp_model_true_pos(void *model, int reader, int lane)
{
    model_t *m = (model_t *)model;

    if (reader < 0 || reader >= MAX_READERS || lane < 0 || lane >= MAX_LANES)
        return -1.0e9;
    return m->true_pos[reader][lane];
}

/* ---------------------------------------------------------------------------
 * Soft averaging
 * ------------------------------------------------------------------------- */
static cap_sector_t *avg_sector(model_t *m, long long sector)
{
    if (sector < 0)
        return NULL;
    return (cap_sector_t *)queue_at(&m->cap_sector, (size_t)sector);
}

static int avg_item_of(const model_t *m, long long sector)
{
    int k;

    for (k = 0; k < m->items; k++)
        if (m->item[k].kind == ITEM_READ && m->item[k].cap == sector)
            return k;
    return -1;
}

/* An item that a later command's illegality removed from the store order */
static int avg_item_gone(const model_t *m, const avg_item_t *item)
{
    return m->command[item->command].illegal;
}

static int avg_ok(const cap_sector_t *cs)
{
    return (int)((it_word(cs->it, cs->final_count, cs->final_forced) >> 59) & 1);
}

/* The step a final keep sector makes: 0 nothing, 1 converged empty, 2 sweep
 * or full (the store decides at sw_start), -1 while its kept report is due */
static int avg_step_kind(const cap_sector_t *cs)
{
    if (avg_ok(cs))
        return 1;
    if (cs->overrun || cs->aligned == 0)
        return 0;
    if (cs->kept < 0)
        return -1;
    return cs->kept ? 2 : 0;
}

/* Why item k cannot be passed by a younger keep step or avg start, or NULL */
static const char *avg_pending(model_t *m, int k, int for_start)
{
    const avg_item_t *item = &m->item[k];
    const cap_sector_t *cs;

    if (avg_item_gone(m, item))
        return NULL;
    if (item->kind == ITEM_WRITE)
        return item->done ? NULL : "its write empty is not made";
    cs = avg_sector(m, item->cap);
    if (!cs)
        return "it is not captured";
    if (cs->avg && !cs->final_known && !(for_start && cs->started))
        return for_start ? "it has neither started nor ended" : "it is not final";
    if (cs->keep && !cs->step_done) {
        if (!cs->final_known)
            return "it is not final";
        if (!cs->it)
            return "it is not decoded";
        if (avg_step_kind(cs) < 0)
            return "its kept report is missing";
        return avg_step_kind(cs) == 2 ? "its sweep is not reported" : "an older step is pending";
    }
    return NULL;
}

static void avg_empty(model_t *m, uint64_t lba)
{
    if (m->store_reads > 0 && m->store_lba == lba)
        m->store_reads = 0;
}

/* Make every write empty and every keep step without a sweep whose turn has
 * come. Each of them commutes with a clear, so the moment does not matter. */
static void avg_progress(model_t *m)
{
    int progress = 1;

    while (progress) {
        int k;

        progress = 0;
        for (k = 0; k < m->items; k++) {
            avg_item_t *item = &m->item[k];
            cap_sector_t *cs;
            int j;
            int ready = 1;

            if (avg_item_gone(m, item))
                continue;
            if (item->kind == ITEM_WRITE) {
                if (item->done || !item->happened)
                    continue;

                /* held behind every older keep or avg sector of its LBA */
                for (j = 0; j < k && ready; j++) {
                    const avg_item_t *older = &m->item[j];
                    const cap_sector_t *os;

                    if (older->kind != ITEM_READ || older->lba != item->lba ||
                        avg_item_gone(m, older))
                        continue;
                    os = avg_sector(m, older->cap);
                    if (!os)
                        continue;
                    if ((os->keep && !os->step_done) || (!os->keep && !os->final_known))
                        ready = 0;
                }
                if (ready) {
                    avg_empty(m, item->lba);
                    item->done = 1;
                    progress = 1;
                }
                continue;
            }

            cs = avg_sector(m, item->cap);
            if (!cs || !cs->keep || cs->step_done || !cs->final_known || !cs->it)
                continue;
            for (j = 0; j < k && ready; j++)
                if (avg_pending(m, j, 0))
                    ready = 0;
            if (!ready)
                continue;
            switch (avg_step_kind(cs)) {
            case 0:
                cs->step_done = 1;
                progress = 1;
                break;
            case 1:
                avg_empty(m, cs->lba48);
                cs->step_done = 1;
                progress = 1;
                break;
            default:
                break;
            }
        }
    }
}

static void avg_mark_write(model_t *m, int command, int frag)
{
    const command_t *c = &m->command[command];
    int k;

    if (command == m->mark_command && frag == m->mark_frag)
        return;
    m->mark_command = command;
    m->mark_frag = frag;
    for (k = 0; k < m->items; k++) {
        avg_item_t *item = &m->item[k];

        if (item->kind == ITEM_WRITE && item->command == command &&
            first_frag_of(c, item->sector) == frag)
            item->happened = 1;
    }
}

int kkp_model_avg_info(void *model, long long sector, int *keep, int *avg, long long *lba)
{
    model_t *m = (model_t *)model;
    const cap_sector_t *cs;

    if (sector < 0)
        return -1;
    cs = avg_sector(m, sector);
    if (!cs)
        return (size_t)sector < queue_seq(&m->cap_sector) ? 0 : -1;
    *keep = cs->keep;
    *avg = cs->avg;
    *lba = (long long)cs->lba48;
    return 1;
}

int kkp_model_avg_kept(void *model, long long sector, int kept)
{
    model_t *m = (model_t *)model;
    cap_sector_t *cs = avg_sector(m, sector);
    int k = avg_item_of(m, sector);
    int j;

    if (!cs || k < 0 || !cs->keep)
        return fail(m, "sector %lld is not a keep sector", sector);
    if (cs->overrun)
        return fail(m, "sector %lld is an overrun and has no slot", sector);
    if (cs->kept >= 0)
        return cs->kept == (kept != 0) ? 1 : fail(m, "sector %lld kept reported twice", sector);

    /* the last older sector that took the staging region */
    avg_progress(m);
    for (j = k - 1; j >= 0; j--) {
        const cap_sector_t *os;

        if (m->item[j].kind != ITEM_READ || avg_item_gone(m, &m->item[j]))
            continue;
        os = avg_sector(m, m->item[j].cap);
        if (os && os->keep && os->kept == 1) {
            if (kept && !os->step_done)
                return fail(m, "sector %lld took the staging region before the store step of "
                               "its owner, sector %lld, ended",
                            sector, m->item[j].cap);
            break;
        }
    }
    if (!kept && j < 0)
        return fail(m, "sector %lld found the staging region busy with no older owner", sector);
    cs->kept = kept != 0;
    avg_progress(m);
    return 1;
}

int kkp_model_avg_final(void *model, long long sector, int count, int forced)
{
    model_t *m = (model_t *)model;
    cap_sector_t *cs = avg_sector(m, sector);

    if (!cs || (!cs->keep && !cs->avg))
        return fail(m, "sector %lld is not a keep or avg sector", sector);
    if (!cs->it && !cs->hold)
        return 0;
    if (cs->final_known) {
        if (count == cs->final_count && (forced != 0) == cs->final_forced)
            return 1;
        return fail(m, "sector %lld final after %d iterations%s, reported %d%s", sector,
                    cs->final_count, cs->final_forced ? " forced" : "", count,
                    forced ? " forced" : "");
    }
    if (cs->hold) {
        if (count != 0)
            return fail(m, "avg sector %lld ends after %d iterations without a first pass",
                        sector, count);
        it_none(cs->hold);
        cs->it = cs->hold;
        cs->hold = NULL;
    } else if (count < 0 || count > cs->it->passes) {
        return fail(m, "sector %lld cannot end after %d iterations (%d in its run)", sector,
                    count, cs->it->passes);
    }
    cs->final_known = 1;
    cs->final_count = count;
    cs->final_forced = forced != 0;
    expect_result(m, cs, count, forced != 0);
    avg_progress(m);
    return 1;
}

int kkp_model_avg_start(void *model, long long sector)
{
    model_t *m = (model_t *)model;
    cap_sector_t *cs;
    it_sector_t *it;
    int k;
    int j;

    if (sector < 0) {
        for (k = 0; k < m->items; k++) {
            const cap_sector_t *os;

            if (m->item[k].kind != ITEM_READ || avg_item_gone(m, &m->item[k]))
                continue;
            os = avg_sector(m, m->item[k].cap);
            if (!os || (os->avg && !os->started && !os->final_known))
                break;
        }
        if (k == m->items)
            return fail(m, "no avg sector waits for its first pass");
        sector = m->item[k].cap;
    }
    cs = avg_sector(m, sector);
    k = avg_item_of(m, sector);
    if (!cs || k < 0 || !cs->avg)
        return fail(m, "sector %lld is not an avg sector", sector);
    if (cs->started || cs->final_known)
        return fail(m, "avg sector %lld started or ended before", sector);
    if (!cs->hold)
        return 0;

    avg_progress(m);
    for (j = 0; j < k; j++) {
        const char *why = avg_pending(m, j, 1);

        if (why)
            return fail(m, "avg sector %lld started while an older %s of LBA %llu waits: %s",
                        sector, m->item[j].kind == ITEM_READ ? "sector" : "write",
                        (unsigned long long)m->item[j].lba, why);
    }

    /* the slot's descriptor fixes these for every pass */
    cs->started = 1;
    cs->used = m->store_reads > 0 && m->store_lba == cs->lba48;
    cs->reads = cs->used ? m->store_reads : 0;
    cs->shift = cs->used ? it_shift(m->store_reads) : 0;
    it = cs->hold;
    cs->hold = NULL;
    it->store = cs->used ? m->store_sum : NULL;
    it->shift = cs->shift;
    it_run(&m->code, it, cs->llr);
    it->store = NULL;
    cs->it = it;
    expect_result(m, cs, it->passes, 0);
    if (!cs->keep) {
        free(cs->llr);
        cs->llr = NULL;
    }
    avg_progress(m);
    return 1;
}

int kkp_model_avg_sweep(void *model, long long lba)
{
    model_t *m = (model_t *)model;
    cap_sector_t *cs = NULL;
    int k;
    int j;
    int fresh;
    int n;

    avg_progress(m);
    for (k = 0; k < m->items; k++) {
        if (m->item[k].kind != ITEM_READ || avg_item_gone(m, &m->item[k]))
            continue;
        cs = avg_sector(m, m->item[k].cap);
        if (cs && cs->keep && !cs->step_done)
            break;
    }
    if (k == m->items || !cs)
        return fail(m, "sweep of LBA %llu with no keep step pending", (unsigned long long)lba);
    for (j = 0; j < k; j++) {
        const char *why = avg_pending(m, j, 0);

        if (why)
            return fail(m, "sweep of sector %lld while an older %s of LBA %llu waits: %s",
                        m->item[k].cap, m->item[j].kind == ITEM_READ ? "sector" : "write",
                        (unsigned long long)m->item[j].lba, why);
    }
    if (!cs->final_known || !cs->it)
        return fail(m, "sweep of sector %lld, which is not final", m->item[k].cap);
    if (avg_step_kind(cs) != 2)
        return fail(m, "sweep of sector %lld, which %s", m->item[k].cap,
                    avg_step_kind(cs) < 0 ? "has no kept report" :
                    avg_ok(cs) ? "converged" : "is not a failed owner with an aligned fragment");
    if ((uint64_t)lba != cs->lba48)
        return fail(m, "sweep of LBA %llu, the next keep step is sector %lld of LBA %llu",
                    (unsigned long long)lba, m->item[k].cap, (unsigned long long)cs->lba48);

    cs->step_done = 1;
    if (m->store_reads == 8 && m->store_lba == cs->lba48) {
        cs->full = 1;
        avg_progress(m);
        return 2;
    }
    fresh = m->store_reads == 0 || m->store_lba != cs->lba48;
    for (n = 0; n < KKP_CW_BITS; n++)
        m->store_sum[n] = (int16_t)((fresh ? 0 : m->store_sum[n]) + cs->llr[n]);
    m->store_lba = cs->lba48;
    m->store_reads = fresh ? 1 : m->store_reads + 1;
    cs->updated = 1;
    avg_progress(m);
    return 1;
}

int kkp_model_avg_clear(void *model, int writes)
{
    model_t *m = (model_t *)model;
    int k;

    if (writes <= m->clr_applied || writes > m->clr_handed)
        return fail(m, "clear after %d AVG_CLR writes, %d handed out and %d applied", writes,
                    m->clr_handed, m->clr_applied);
    for (k = 0; k < m->items; k++) {
        const cap_sector_t *cs;

        if (m->item[k].kind != ITEM_READ)
            continue;
        cs = avg_sector(m, m->item[k].cap);
        if (cs && cs->started && cs->used && !cs->final_known)
            return fail(m, "clear while avg sector %lld combines the store and is not final",
                        m->item[k].cap);
    }
    avg_progress(m);
    m->store_reads = 0;
    m->clr_applied = writes;
    return 1;
}

int kkp_model_avg_state(void *model, int *reads, long long *lba, int *pending)
{
    model_t *m = (model_t *)model;

    avg_progress(m);
    *reads = m->store_reads;
    *lba = (long long)m->store_lba;
    *pending = m->clr_handed > m->clr_applied;
    return 1;
}

static void pack(unsigned int *data, int words, const int *values, int width)
{
    int r;

    memset(data, 0, (size_t)words * sizeof *data);
    for (r = 0; r < KKP_Z; r++) {
        unsigned int v = (unsigned int)values[r] & ((1u << width) - 1u);
        int bit;

        for (bit = 0; bit < width; bit++)
            if ((v >> bit) & 1u)
                data[(width * r + bit) / 32] |= 1u << ((width * r + bit) % 32);
    }
}

int kkp_model_avg_store_col(void *model, int column, unsigned int *data)
{
    model_t *m = (model_t *)model;
    int values[KKP_Z];
    int r;

    if (column < 0 || column >= KKP_COLS)
        return -1;
    avg_progress(m);
    for (r = 0; r < KKP_Z; r++)
        values[r] = m->store_sum[KKP_Z * column + r];
    pack(data, KKP_STORE_WORDS, values, 9);
    return 1;
}

int kkp_model_avg_sector(void *model, long long sector, int *used, int *reads, int *shift)
{
    model_t *m = (model_t *)model;
    const cap_sector_t *cs = avg_sector(m, sector);

    if (!cs)
        return sector >= 0 && (size_t)sector < queue_seq(&m->cap_sector) ? 0 : -1;
    if (!cs->it)
        return 0;
    *used = cs->used;
    *shift = cs->shift;
    *reads = cs->it->passes == 0 || (cs->final_known && cs->final_count == 0)
                 ? 0
                 : cs->used ? 1 + cs->reads : 1;
    return 1;
}

int kkp_model_avg_result(void *model, long long sector, int count, long long *word, int *passes)
{
    model_t *m = (model_t *)model;
    const cap_sector_t *cs = avg_sector(m, sector);

    if (!cs)
        return sector >= 0 && (size_t)sector < queue_seq(&m->cap_sector) ? 0 : -1;
    if (!cs->it)
        return 0;
    if (count < 0 || count > cs->it->passes)
        return -1;
    *word = it_word(cs->it, count, 0);
    *passes = cs->it->passes;
    return 1;
}

static int avg_column(model_t *m, long long sector, int pass, int column, unsigned int *data,
                      int which)
{
    const cap_sector_t *cs = avg_sector(m, sector);
    const int8_t *llr;
    int values[KKP_Z];
    int r;

    if (!cs)
        return sector >= 0 && (size_t)sector < queue_seq(&m->cap_sector) ? 0 : -1;
    if (!cs->it)
        return cs->overrun || (cs->flags & (1 << KKP_F_SYNCFAIL)) ? -1 : 0;
    if (pass < 1 || pass > cs->it->passes || pass > IT_PASSES_MAX || column < 0 ||
        column >= KKP_COLS)
        return -1;
    llr = which == 0 ? (cs->it->pass_load[pass] ? cs->it->pass_load[pass]
                                                : cs->it->pass_chan[pass])
        : which == 1 ? cs->it->pass_chan[pass]
                     : cs->it->pass_ext[pass];
    if (!llr)
        return -1;
    for (r = 0; r < KKP_Z; r++)
        values[r] = llr[KKP_Z * column + r];
    pack(data, KKP_COL_WORDS, values, 6);
    return 1;
}

int kkp_model_avg_load(void *model, long long sector, int pass, int column, unsigned int *data)
{
    return avg_column((model_t *)model, sector, pass, column, data, 0);
}

int kkp_model_avg_chan(void *model, long long sector, int pass, int column, unsigned int *data)
{
    return avg_column((model_t *)model, sector, pass, column, data, 1);
}

int kkp_model_avg_ext(void *model, long long sector, int pass, int column, unsigned int *data)
{
    return avg_column((model_t *)model, sector, pass, column, data, 2);
}

int kkp_model_exp_tuser(void *model, int *tuser)
{
    model_t *m = (model_t *)model;
    const expect_t *head = (const expect_t *)queue_head(&m->stat);
    const cap_sector_t *cs;
    int reads;

    if (!head || !head->ready)
        return 0;
    cs = avg_sector(m, head->sector);
    if (!cs || (!cs->keep && !cs->avg)) {
        *tuser = 0;
        return 1;
    }
    if (!cs->final_known || !cs->it)
        return 0;
    avg_progress(m);
    if (cs->keep && !cs->overrun && cs->kept < 0)
        return fail(m, "sector %lld has no kept report", head->sector);
    if (cs->keep && !cs->step_done)
        return 0;
    reads = cs->final_count == 0 ? 0 : cs->used ? 1 + cs->reads : 1;
    *tuser = reads | (cs->used && cs->final_count > 0 ? KKP_AVG_USED : 0) |
             (cs->updated ? KKP_AVG_UPDATED : 0) | (cs->full ? KKP_AVG_FULL : 0) |
             (cs->keep && !cs->overrun && cs->kept == 0 ? KKP_AVG_BUSY : 0);
    return 1;
}
