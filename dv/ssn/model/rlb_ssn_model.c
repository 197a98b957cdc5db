/* Streaming-scan network reference model */
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rlb_ssn_core.h"
#include "rlb_ssn_model.h"

#define EVENT_RING 1024
#define WORD_RING 256
/* Samples wait for their out word to leave the network, up to NETWORK_LATENCY cycles */
#define SAMPLE_RING 256
#define SESSION_SLOTS 4
#define MAX_SLICE_BITS (3 * SSM_MAX_LANES)
#define MAX_STREAM_BITS (1ll << 27)
#define NEVER (-1)

/* Host events, by the cycle in which they show */
#define EV_SHIFT (1u << 0)
#define EV_CAPTURE (1u << 1)
#define EV_SCAN_FALL (1u << 2)
#define EV_SCAN_RISE (1u << 3)
#define EV_COMPARE (1u << 4)
#define EV_FINISH (1u << 5)
#define EV_PROGRESS (1u << 6)

/* Packet kinds */
#define KIND_SHIFT 0
#define KIND_CAPTURE 1
#define KIND_TRAILER 2

typedef struct {
    uint32_t packet_bits, shift_length, capture_packets, patterns, settle, pulses;
    uint32_t mode[SSM_MAX_HOSTS], offset[SSM_MAX_HOSTS], in_bits[SSM_MAX_HOSTS],
        out_bits[SSM_MAX_HOSTS];
} config_t;

typedef struct {
    int id;
    int state;
    config_t cfg;
    uint32_t cfg_error;
    int64_t r, k, a, e, q, idle;
    int aborted;
    int first_active;
    int64_t total_packets, total_words, words_taken;
    uint64_t total_bits;
} session_t;

typedef struct {
    int64_t cycle;
    unsigned flags;
    uint32_t in_bits;
    int64_t shift;
    int64_t sample;
    uint32_t expected, mask;
} slot_t;

typedef struct {
    /* Build */
    int in_lanes, out_lanes, hop, delay;

    /* Walk */
    uint64_t packet;
    uint32_t packet_bit;
    uint8_t slice[MAX_SLICE_BITS];

    /* Pins */
    int scan_en, shift_en, capture_en;
    uint32_t chan_in;
    int64_t scan_rise;

    /* Results */
    int finished, fail;
    uint32_t fail_count, first_pattern, first_shift, first_mask;
    int preset_pending;
    uint32_t preset_value;
    int compare_now;
    int64_t compare_sample;
    uint32_t compare_lanes;

    /* Samples by shift index */
    uint32_t sample[SAMPLE_RING];
    int64_t sample_shift[SAMPLE_RING];
    int sample_session[SAMPLE_RING];

    slot_t slot[EVENT_RING];
    ssc_core_t core[2];

    /* DUT-side contract */
    int dut_scan_en;
    int64_t dut_scan_rise;
} host_t;

/* One input word and the out bits that unload hosts put into it */
typedef struct {
    int64_t cycle;
    uint64_t data;
    int valid;
    int session;
    uint64_t replace[SSM_MAX_HOSTS];
    int64_t packet_shift[SSM_MAX_HOSTS][SSM_MAX_BUS_WIDTH];
    uint8_t lane[SSM_MAX_HOSTS][SSM_MAX_BUS_WIDTH];
} word_t;

typedef struct {
    int64_t cycle;
    int start, abort;
} request_t;

static struct {
    int bus_width, num_hosts, max_packet_bits, latency;
    host_t host[SSM_MAX_HOSTS];
    config_t staged;

    session_t session[SESSION_SLOTS];
    int session_count;
    int current;

    /* Cycle and inputs */
    int64_t now;
    int64_t last_reset;
    int reset_pending;
    word_t word[WORD_RING];
    request_t request[8];
    int requests;
    int64_t ignored_flag_at[8];
    int ignored_pending;
    int starts_ignored;

    /* Registers and ports in the current cycle */
    int busy, done, pass, fail, active, aborted_flag, cfg_err_flag, ignored_flag;
    uint32_t cfg_error, progress, irq_events;
    int out_valid;
    uint64_t out_data;

    /* Stream of ssm_stream_make */
    uint8_t *stream;
    int64_t stream_bits, stream_words;
    config_t stream_cfg;

    int dut_errors;
    int model_errors;
    char error_text[256];
} m;

static void model_error(const char *format, ...)
{
    va_list args;

    m.model_errors++;
    va_start(args, format);
    vsnprintf(m.error_text, sizeof(m.error_text), format, args);
    va_end(args);
}

static session_t *current(void)
{
    return m.current < 0 ? NULL : &m.session[m.current % SESSION_SLOTS];
}

static session_t *session_by_id(int id)
{
    session_t *s = &m.session[id % SESSION_SLOTS];

    return s->id == id ? s : NULL;
}

static int is_active(const config_t *cfg, int h)
{
    return cfg->mode[h] == SSM_MODE_UNLOAD || cfg->mode[h] == SSM_MODE_COMPARE;
}

static uint32_t lane_mask(uint32_t lanes)
{
    return lanes >= 32 ? 0xFFFFFFFFu : (1u << lanes) - 1u;
}

static uint32_t slice_bits(const config_t *cfg, int h)
{
    uint32_t in = cfg->in_bits[h], out = cfg->out_bits[h];

    if (cfg->mode[h] == SSM_MODE_COMPARE)
        return in + 2 * out;
    return in > out ? in : out;
}

static int64_t total_packets(const config_t *cfg)
{
    int64_t s = cfg->shift_length, c = cfg->capture_packets, p = cfg->patterns;

    return p * (s + c) + s + 1;
}

/* Kind of packet n and, for a shift-type packet, its shift index */
static int packet_kind(const config_t *cfg, uint64_t n, int64_t *shift)
{
    uint64_t s = cfg->shift_length, c = cfg->capture_packets, p = cfg->patterns;
    uint64_t rest;

    if (n < p * (s + c)) {
        uint64_t pattern = n / (s + c), q = n % (s + c);

        if (q >= s)
            return KIND_CAPTURE;
        *shift = (int64_t)(pattern * s + q);
        return KIND_SHIFT;
    }
    rest = n - p * (s + c);
    *shift = (int64_t)(p * s + rest);
    return rest < s ? KIND_SHIFT : KIND_TRAILER;
}

/* Packet that carries shift-type index k */
static uint64_t packet_of_shift(const config_t *cfg, int64_t k)
{
    uint64_t s = cfg->shift_length, c = cfg->capture_packets, p = cfg->patterns;

    if ((uint64_t)k < p * s)
        return ((uint64_t)k / s) * (s + c) + (uint64_t)k % s;
    return p * (s + c) + ((uint64_t)k - p * s);
}

static int window(const config_t *cfg)
{
    return 2 * (int)cfg->settle + (int)cfg->pulses + 2;
}

static uint32_t check(const config_t *cfg)
{
    uint32_t causes = 0;
    int any_active = 0;

    for (int h = 0; h < m.num_hosts; h++) {
        const host_t *host = &m.host[h];

        if (cfg->mode[h] == 3)
            causes |= SSM_ERR_MODE;
        if (!is_active(cfg, h))
            continue;
        any_active = 1;
        if (cfg->offset[h] + slice_bits(cfg, h) > cfg->packet_bits)
            causes |= SSM_ERR_SLICE_END;
        if (cfg->in_bits[h] == 0 || cfg->in_bits[h] > (uint32_t)host->in_lanes ||
            cfg->out_bits[h] == 0 || cfg->out_bits[h] > (uint32_t)host->out_lanes)
            causes |= SSM_ERR_LANES;
        if (cfg->mode[h] != SSM_MODE_UNLOAD)
            continue;
        for (int g = 0; g < m.num_hosts; g++) {
            uint32_t a = cfg->offset[h], b = a + slice_bits(cfg, h);
            uint32_t c = cfg->offset[g], d = c + slice_bits(cfg, g);

            if (g != h && is_active(cfg, g) && a < d && c < b)
                causes |= SSM_ERR_OVERLAP;
        }
    }
    if (!any_active)
        causes |= SSM_ERR_NO_HOST;
    if (cfg->packet_bits < (uint32_t)m.bus_width || cfg->packet_bits > (uint32_t)m.max_packet_bits)
        causes |= SSM_ERR_PACKET_BITS;
    if (cfg->shift_length == 0 || cfg->shift_length > 4096)
        causes |= SSM_ERR_SHIFT_LENGTH;
    if (cfg->patterns == 0 || cfg->patterns > (1u << 24))
        causes |= SSM_ERR_PATTERNS;
    if (cfg->settle == 0)
        causes |= SSM_ERR_SETTLE;
    if (cfg->pulses == 0 || cfg->pulses > 4)
        causes |= SSM_ERR_PULSES;
    if ((uint64_t)(cfg->capture_packets + 1) * cfg->packet_bits <
        (uint64_t)window(cfg) * (uint64_t)m.bus_width)
        causes |= SSM_ERR_WINDOW;
    return causes;
}

/* Build */
static void clear_host_state(host_t *host)
{
    host->packet = 0;
    host->packet_bit = 0;
    host->scan_en = host->shift_en = host->capture_en = 0;
    host->chan_in = 0;
    host->scan_rise = NEVER;
    host->finished = host->fail = 0;
    host->fail_count = host->first_pattern = host->first_shift = host->first_mask = 0;
    host->preset_pending = 0;
    host->compare_now = 0;
    for (int i = 0; i < EVENT_RING; i++)
        host->slot[i].cycle = NEVER;
    for (int i = 0; i < SAMPLE_RING; i++)
        host->sample_shift[i] = NEVER;
}

static void clear_registers(void)
{
    m.busy = m.done = m.pass = m.fail = m.active = 0;
    m.aborted_flag = m.cfg_err_flag = m.ignored_flag = 0;
    m.cfg_error = m.progress = m.irq_events = 0;
    m.requests = 0;
    m.ignored_pending = 0;
    m.current = -1;
    for (int i = 0; i < SESSION_SLOTS; i++)
        m.session[i].id = -1;
    for (int i = 0; i < WORD_RING; i++)
        m.word[i].cycle = NEVER;
    for (int h = 0; h < SSM_MAX_HOSTS; h++)
        clear_host_state(&m.host[h]);
}

static void update_delays(void)
{
    int delay = SSM_INPUT_LATENCY;

    for (int h = 0; h < m.num_hosts; h++) {
        m.host[h].delay = delay;
        delay += SSM_HOST_LATENCY + m.host[h].hop;
    }
    m.latency = delay;
}

int ssm_build(int bus_width, int num_hosts, int max_packet_bits)
{
    if (bus_width < 8 || bus_width > SSM_MAX_BUS_WIDTH || num_hosts < 1 ||
        num_hosts > SSM_MAX_HOSTS || max_packet_bits < bus_width ||
        max_packet_bits > SSM_PACKET_LIMIT)
        return -1;
    for (int h = 0; h < SSM_MAX_HOSTS; h++) {
        for (int side = 0; side < 2; side++)
            ssc_free(&m.host[h].core[side]);
    }
    m.bus_width = bus_width;
    m.num_hosts = num_hosts;
    m.max_packet_bits = max_packet_bits;
    memset(&m.staged, 0, sizeof(m.staged));
    for (int h = 0; h < num_hosts; h++) {
        m.host[h].in_lanes = m.host[h].out_lanes = 1;
        m.host[h].hop = 0;
        m.host[h].dut_scan_en = 0;
        m.host[h].dut_scan_rise = NEVER;
        for (int side = 0; side < 2; side++)
            ssc_init(&m.host[h].core[side], 1, 1);
    }
    update_delays();
    clear_registers();
    m.now = NEVER;
    m.last_reset = NEVER;
    m.reset_pending = 0;
    m.session_count = 0;
    m.starts_ignored = 0;
    m.dut_errors = 0;
    m.model_errors = 0;
    m.error_text[0] = 0;
    return 0;
}

int ssm_host(int h, int in_lanes, int out_lanes, int hop_stages)
{
    if (h < 0 || h >= m.num_hosts || in_lanes < 1 || in_lanes > SSM_MAX_LANES || out_lanes < 1 ||
        out_lanes > SSM_MAX_LANES || hop_stages < 0 || hop_stages > SSM_MAX_HOP_STAGES)
        return -1;
    m.host[h].in_lanes = in_lanes;
    m.host[h].out_lanes = out_lanes;
    m.host[h].hop = hop_stages;
    for (int side = 0; side < 2; side++) {
        ssc_free(&m.host[h].core[side]);
        if (ssc_init(&m.host[h].core[side], in_lanes, out_lanes) != 0)
            return -1;
    }
    update_delays();
    return 0;
}

int ssm_network_latency(void)
{
    return m.latency;
}

int ssm_host_delay(int h)
{
    return h >= 0 && h <= m.num_hosts ? (h == m.num_hosts ? m.latency : m.host[h].delay) : -1;
}

/* Configuration */
void ssm_set_session(uint32_t packet_bits, uint32_t shift_length, uint32_t capture_packets,
                     uint32_t patterns, uint32_t settle, uint32_t pulses)
{
    m.staged.packet_bits = packet_bits & 0x1FFFu;
    m.staged.shift_length = shift_length & 0x1FFFu;
    m.staged.capture_packets = capture_packets & 0xFFFu;
    m.staged.patterns = patterns & 0x1FFFFFFu;
    m.staged.settle = settle & 0xFFu;
    m.staged.pulses = pulses & 0x7u;
}

void ssm_set_host(int h, uint32_t mode, uint32_t offset, uint32_t in_bits, uint32_t out_bits)
{
    if (h < 0 || h >= SSM_MAX_HOSTS)
        return;
    m.staged.mode[h] = mode & 0x3u;
    m.staged.offset[h] = offset & 0xFFFu;
    m.staged.in_bits[h] = in_bits & 0x3Fu;
    m.staged.out_bits[h] = out_bits & 0x3Fu;
}

uint32_t ssm_cfg_check(void)
{
    return check(&m.staged);
}

int ssm_window(void)
{
    return window(&m.staged);
}

int ssm_slice_bits(int h)
{
    return h >= 0 && h < m.num_hosts ? (int)slice_bits(&m.staged, h) : -1;
}

int64_t ssm_total_packets(void)
{
    return total_packets(&m.staged);
}

int64_t ssm_total_words(void)
{
    return (total_packets(&m.staged) * m.staged.packet_bits + m.bus_width - 1) / m.bus_width;
}

/* Requests */
void ssm_ctrl_write(int64_t cycle, int start, int abort)
{
    if (!start && !abort)
        return;
    if (m.requests >= 8) {
        model_error("more than eight CTRL writes waiting");
        return;
    }
    m.request[m.requests].cycle = cycle;
    m.request[m.requests].start = start;
    m.request[m.requests].abort = abort;
    m.requests++;
}

/* Host events */
static void schedule(int h, int64_t cycle, unsigned flag, slot_t **out)
{
    slot_t *slot = &m.host[h].slot[cycle % EVENT_RING];

    if (slot->cycle != cycle) {
        if (slot->cycle > m.now)
            model_error("host %d event ring overflow at cycle %lld", h, (long long)cycle);
        memset(slot, 0, sizeof(*slot));
        slot->cycle = cycle;
    }
    if (slot->flags & flag)
        model_error("host %d has two events of kind 0x%x in cycle %lld", h, flag,
                    (long long)cycle);
    slot->flags |= flag;
    if (out)
        *out = slot;
}

/* Act on a slice that completes in a word seen in cycle seen */
static void complete_slice(session_t *s, int h, int kind, int64_t k, int64_t seen)
{
    const config_t *cfg = &s->cfg;
    host_t *host = &m.host[h];
    uint32_t in_bits = cfg->in_bits[h], out_bits = cfg->out_bits[h];
    int64_t shifts = (int64_t)(cfg->patterns + 1) * cfg->shift_length;
    slot_t *slot;

    if (kind == KIND_CAPTURE)
        return;

    /* Shift with the IN bits */
    if (kind == KIND_SHIFT && k < shifts) {
        uint32_t lanes = 0;
        int64_t x = seen + 2;

        for (uint32_t i = 0; i < in_bits; i++)
            lanes |= (uint32_t)host->slice[i] << i;
        schedule(h, x, EV_SHIFT, &slot);
        slot->in_bits = lanes;
        slot->shift = k;

        /* Capture window after the last shift of a pattern's load */
        if (k < (int64_t)cfg->patterns * cfg->shift_length &&
            k % cfg->shift_length == cfg->shift_length - 1) {
            schedule(h, x + 1, EV_SCAN_FALL, NULL);
            for (uint32_t pulse = 0; pulse < cfg->pulses; pulse++)
                schedule(h, x + 1 + cfg->settle + pulse, EV_CAPTURE, NULL);
            schedule(h, x + 2 + cfg->settle + cfg->pulses, EV_SCAN_RISE, NULL);
            if (h == s->first_active)
                schedule(h, x + 2 + cfg->settle, EV_PROGRESS, NULL);
        }
    }

    /* Compare of sample k - 1 */
    if (cfg->mode[h] == SSM_MODE_COMPARE && k >= (int64_t)cfg->shift_length + 1) {
        uint32_t expected = 0, mask = 0;

        for (uint32_t i = 0; i < out_bits; i++) {
            expected |= (uint32_t)host->slice[in_bits + i] << i;
            mask |= (uint32_t)host->slice[in_bits + out_bits + i] << i;
        }
        schedule(h, seen + 3, EV_COMPARE, &slot);
        slot->sample = k - 1;
        slot->expected = expected;
        slot->mask = mask;
    }

    if (kind == KIND_TRAILER)
        schedule(h, seen + 4, EV_FINISH, NULL);
}

/* Walk the bits of session word n for every active host */
static void walk_word(session_t *s, int64_t cycle, uint64_t data, word_t *word)
{
    const config_t *cfg = &s->cfg;
    uint64_t first_bit = (uint64_t)s->words_taken * (uint64_t)m.bus_width;

    word->session = s->id;
    for (int h = 0; h < m.num_hosts; h++) {
        host_t *host = &m.host[h];
        uint32_t offset = cfg->offset[h], slice = slice_bits(cfg, h);
        int64_t seen = cycle + host->delay;

        word->replace[h] = 0;
        if (!is_active(cfg, h))
            continue;
        for (int b = 0; b < m.bus_width; b++) {
            if (first_bit + (uint64_t)b >= s->total_bits)
                break;
            if (host->packet_bit >= offset && host->packet_bit < offset + slice) {
                uint32_t i = host->packet_bit - offset;
                int64_t k = -1;
                int kind = packet_kind(cfg, host->packet, &k);

                host->slice[i] = (uint8_t)((data >> b) & 1u);
                if (cfg->mode[h] == SSM_MODE_UNLOAD && i < cfg->out_bits[h] &&
                    kind != KIND_CAPTURE) {
                    word->replace[h] |= 1ull << b;
                    word->packet_shift[h][b] = k;
                    word->lane[h][b] = (uint8_t)i;
                }
                if (i == slice - 1)
                    complete_slice(s, h, kind, k, seen);
            }
            host->packet_bit++;
            if (host->packet_bit == cfg->packet_bits) {
                host->packet_bit = 0;
                host->packet++;
            }
        }
    }
    s->words_taken++;
}

static int sample_of(int h, int session, int64_t k, uint32_t *lanes)
{
    host_t *host = &m.host[h];
    int i = (int)(k % SAMPLE_RING);

    if (host->sample_shift[i] != k || host->sample_session[i] != session)
        return -1;
    *lanes = host->sample[i];
    return 0;
}

/* Pins, results and the model-side core of host h in cycle t */
static void host_cycle(session_t *s, int h, int64_t t)
{
    host_t *host = &m.host[h];
    slot_t *slot = &host->slot[t % EVENT_RING];
    unsigned flags = slot->cycle == t ? slot->flags : 0;
    int stopped = s && s->aborted && t >= s->q + 2;
    int frozen = s && s->aborted && t > s->q + 2;
    const config_t *cfg = s ? &s->cfg : NULL;

    host->shift_en = host->capture_en = 0;
    host->compare_now = 0;
    if (host->preset_pending) {
        host->fail_count = host->preset_value;
        host->preset_pending = 0;
    }
    if (!s)
        goto clock;

    /* Pins */
    if (stopped) {
        host->scan_en = 0;
    } else {
        if (flags & EV_SCAN_FALL)
            host->scan_en = 0;
        if (flags & EV_SCAN_RISE) {
            host->scan_en = 1;
            host->scan_rise = t;
        }
        if (flags & EV_FINISH)
            host->scan_en = 0;
        if (flags & EV_CAPTURE) {
            host->capture_en = 1;
            if (host->scan_en)
                model_error("host %d capture with scan_en high in cycle %lld", h, (long long)t);
        }
        if (flags & EV_SHIFT) {
            int i = (int)(slot->shift % SAMPLE_RING);

            if (!host->scan_en || t < host->scan_rise + (int64_t)cfg->settle)
                model_error("host %d shift %lld in cycle %lld inside the capture window or settle",
                            h, (long long)slot->shift, (long long)t);
            host->shift_en = 1;
            host->chan_in = slot->in_bits;
            host->sample[i] =
                ssc_chan_out(&host->core[SSM_SIDE_MODEL]) & lane_mask(cfg->out_bits[h]);
            host->sample_shift[i] = slot->shift;
            host->sample_session[i] = s->id;
        }
    }

    /* Results, held from Q + 2 of an abort */
    if (!frozen) {
        if (flags & EV_COMPARE) {
            uint32_t lanes = 0, failing;
            int64_t k = slot->sample;

            if (sample_of(h, s->id, k, &lanes) != 0)
                model_error("host %d sample %lld missing at its compare", h, (long long)k);
            failing = (lanes ^ slot->expected) & slot->mask;
            host->compare_now = 1;
            host->compare_sample = k;
            host->compare_lanes = failing;
            if (failing) {
                if (!host->fail) {
                    host->fail = 1;
                    host->first_pattern = (uint32_t)(k / cfg->shift_length - 1);
                    host->first_shift = (uint32_t)(k % cfg->shift_length);
                    host->first_mask = failing;
                }
                if (host->fail_count != 0xFFFFFFFFu)
                    host->fail_count++;
            }
        }
        if (flags & EV_FINISH)
            host->finished = 1;
        if (flags & EV_PROGRESS)
            m.progress++;
    }

clock:
    ssc_clock(&host->core[SSM_SIDE_MODEL], host->shift_en, host->capture_en, host->chan_in);
}

/* Session timeline in cycle t, before the requests of t are arbitrated */
static void session_cycle(int64_t t)
{
    session_t *s = current();

    m.irq_events = 0;
    for (int i = 0; i < m.ignored_pending;) {
        if (m.ignored_flag_at[i] == t) {
            m.ignored_flag = 1;
            m.irq_events |= SSM_IRQ_START_IGNORED;
            m.ignored_flag_at[i] = m.ignored_flag_at[--m.ignored_pending];
        } else {
            i++;
        }
    }
    if (!s)
        return;

    /* Clear at R + 2 */
    if (t == s->r + 2) {
        m.busy = 1;
        m.done = m.pass = m.fail = 0;
        m.cfg_error = 0;
        m.aborted_flag = m.cfg_err_flag = m.ignored_flag = 0;
        m.progress = 0;
        for (int h = 0; h < m.num_hosts; h++) {
            host_t *host = &m.host[h];

            host->finished = host->fail = 0;
            host->fail_count = host->first_pattern = host->first_shift = host->first_mask = 0;
        }
    }

    /* Outcome of the check at K */
    if (t == s->k && !s->aborted) {
        if (s->cfg_error) {
            m.done = m.fail = 1;
            m.cfg_err_flag = 1;
            m.cfg_error = s->cfg_error;
            m.busy = 0;
            m.irq_events |= SSM_IRQ_DONE | SSM_IRQ_FAIL | SSM_IRQ_CFG_ERR;
            s->state = SSM_STATE_REFUSED;
            s->idle = t;
        } else {
            s->state = SSM_STATE_RUNNING;
            for (int h = 0; h < m.num_hosts; h++) {
                host_t *host = &m.host[h];

                host->chan_in = 0;
                host->packet = 0;
                host->packet_bit = 0;
                if (is_active(&s->cfg, h)) {
                    host->scan_en = 1;
                    host->scan_rise = t;
                }
            }
        }
    }

    if (t == s->a && s->state == SSM_STATE_RUNNING && !(s->aborted && t >= s->q + 2))
        m.active = 1;
    if (s->aborted && t == s->q + 2)
        m.active = 0;

    /* Session end */
    if (t == s->e) {
        int failed = 0;

        for (int h = 0; h < m.num_hosts; h++)
            failed |= s->cfg.mode[h] == SSM_MODE_COMPARE && m.host[h].fail;
        m.done = 1;
        m.pass = !failed;
        m.fail = failed;
        m.active = 0;
        m.busy = 0;
        m.irq_events |= SSM_IRQ_DONE | (failed ? SSM_IRQ_FAIL : 0);
        s->state = SSM_STATE_ENDED;
    }

    /* End of an abort's drain */
    if (s->aborted && t == s->idle) {
        m.busy = 0;
        m.aborted_flag = 1;
        m.irq_events |= SSM_IRQ_ABORT;
    }
}

/* Flag a chain of an active host that the first load cannot flush */
static void check_chain_lengths(const config_t *cfg)
{
    for (int h = 0; h < m.num_hosts; h++) {
        for (int side = 0; side < 2 && is_active(cfg, h); side++) {
            const ssc_core_t *core = &m.host[h].core[side];

            for (int lane = 0; lane < core->chains; lane++) {
                if ((uint32_t)core->length[lane] > cfg->shift_length) {
                    model_error("host %d lane %d chain of %d flops is longer than SHIFT_LENGTH %u",
                                h, lane, core->length[lane], cfg->shift_length);
                    return;
                }
            }
        }
    }
}

static void arbitrate(int64_t t, int rst_n)
{
    for (int i = 0; i < m.requests;) {
        request_t request = m.request[i];

        /* Drop a write that completes in a reset cycle */
        if (!rst_n && request.cycle + 1 <= t) {
            m.request[i] = m.request[--m.requests];
            continue;
        }
        if (request.cycle + 1 != t) {
            if (request.cycle + 1 < t) {
                model_error("CTRL write of cycle %lld reported after its arbitration",
                            (long long)request.cycle);
                m.request[i] = m.request[--m.requests];
            } else {
                i++;
            }
            continue;
        }
        m.request[i] = m.request[--m.requests];

        /* Abort */
        if (request.abort && m.busy) {
            session_t *s = current();

            if (s && !s->aborted) {
                s->aborted = 1;
                s->q = request.cycle;
                s->idle = request.cycle + 2 + m.latency;
                s->e = NEVER;
                s->state = SSM_STATE_ABORTED;
            }
            if (request.start) {
                if (m.ignored_pending < 8)
                    m.ignored_flag_at[m.ignored_pending++] = t + 1;
                m.starts_ignored++;
            }
            continue;
        }
        if (!request.start)
            continue;

        /* Start */
        if (m.busy) {
            if (m.ignored_pending < 8)
                m.ignored_flag_at[m.ignored_pending++] = t + 1;
            m.starts_ignored++;
            continue;
        }
        {
            int id = m.session_count++;
            session_t *s = &m.session[id % SESSION_SLOTS];
            const config_t *cfg = &m.staged;

            memset(s, 0, sizeof(*s));
            s->id = id;
            s->state = SSM_STATE_CHECKING;
            s->cfg = *cfg;
            s->cfg_error = check(cfg);
            s->r = request.cycle;
            s->k = request.cycle + m.num_hosts + 4;
            s->a = s->cfg_error ? NEVER : s->k + cfg->settle;
            s->e = s->q = s->idle = NEVER;
            s->first_active = -1;
            for (int h = m.num_hosts - 1; h >= 0; h--) {
                if (is_active(cfg, h))
                    s->first_active = h;
            }
            if (!s->cfg_error)
                check_chain_lengths(cfg);
            s->total_packets = total_packets(cfg);
            s->total_bits = (uint64_t)s->total_packets * cfg->packet_bits;
            s->total_words =
                (int64_t)((s->total_bits + (uint64_t)m.bus_width - 1) / (uint64_t)m.bus_width);
            m.current = id;
            for (int h = 0; h < m.num_hosts; h++) {
                for (int j = 0; j < EVENT_RING; j++)
                    m.host[h].slot[j].cycle = NEVER;
            }
            /* Busy is set at R + 2 by session_cycle */
        }
    }
}

/* Out word of cycle t */
static void output_cycle(int64_t t)
{
    int64_t c = t - m.latency;
    word_t *word = &m.word[((c % WORD_RING) + WORD_RING) % WORD_RING];

    m.out_valid = 0;
    m.out_data = 0;
    if (c < 0 || word->cycle != c || m.last_reset >= c)
        return;
    m.out_valid = word->valid;
    m.out_data = word->data;
    if (word->session < 0)
        return;
    {
        session_t *s = session_by_id(word->session);

        if (!s) {
            model_error("session of the word of cycle %lld is gone", (long long)c);
            return;
        }
        for (int h = 0; h < m.num_hosts; h++) {
            int64_t seen = c + m.host[h].delay;

            if (!word->replace[h] || (s->aborted && seen >= s->q - 1))
                continue;
            for (int b = 0; b < m.bus_width; b++) {
                int64_t packet_shift = word->packet_shift[h][b];
                uint32_t lanes = 0;
                uint64_t bit = 0;

                if (!((word->replace[h] >> b) & 1u))
                    continue;
                if (packet_shift > (int64_t)s->cfg.shift_length) {
                    if (sample_of(h, s->id, packet_shift - 1, &lanes) != 0)
                        model_error("host %d sample %lld missing for the word of cycle %lld", h,
                                    (long long)(packet_shift - 1), (long long)c);
                    bit = (lanes >> word->lane[h][b]) & 1u;
                }
                m.out_data = (m.out_data & ~(1ull << b)) | (bit << b);
            }
        }
    }
}

static void take_input(int64_t t, uint64_t data, int valid)
{
    word_t *word = &m.word[t % WORD_RING];
    session_t *s = current();

    if (m.bus_width < 64)
        data &= (1ull << m.bus_width) - 1u;
    word->cycle = t;
    word->data = data;
    word->valid = valid;
    word->session = -1;
    if (valid && s && m.active && s->state == SSM_STATE_RUNNING && s->words_taken < s->total_words)
        walk_word(s, t, data, word);
}

/* Reset of the last rst_n-low cycle, keeping the writes decided after it */
static void reset_now(void)
{
    request_t kept[8];
    int count = 0;

    for (int i = 0; i < m.requests; i++) {
        if (m.request[i].cycle > m.last_reset)
            kept[count++] = m.request[i];
    }
    clear_registers();
    memcpy(m.request, kept, sizeof(kept[0]) * (size_t)count);
    m.requests = count;
    m.out_valid = 0;
}

int ssm_cycle(int64_t cycle, int rst_n, uint64_t in_data, int in_valid)
{
    session_t *s;

    if (m.now != NEVER && cycle != m.now + 1) {
        model_error("cycle %lld follows cycle %lld", (long long)cycle, (long long)m.now);
        return -1;
    }
    m.now = cycle;

    /*
     * Apply the reset of the previous cycle only now, because the outputs of a
     * reset cycle still come from the flops of the cycle before it
     */
    if (m.reset_pending) {
        reset_now();
        m.reset_pending = 0;
    }

    session_cycle(cycle);
    arbitrate(cycle, rst_n);
    s = current();

    /* Hosts */
    for (int h = 0; h < m.num_hosts; h++)
        host_cycle(s && s->state != SSM_STATE_CHECKING && s->state != SSM_STATE_REFUSED ? s : NULL,
                   h, cycle);

    /* Session end: F is the first cycle with every active host finished */
    if (s && s->state == SSM_STATE_RUNNING && s->e == NEVER && !s->aborted) {
        int all = 1;

        for (int h = 0; h < m.num_hosts; h++)
            all &= !is_active(&s->cfg, h) || m.host[h].finished;
        if (all) {
            s->e = cycle + 1;
            s->idle = cycle + 1;
        }
    }

    output_cycle(cycle);
    take_input(cycle, in_data, in_valid && rst_n);

    /* Reset at the end of this cycle */
    if (!rst_n) {
        m.last_reset = cycle;
        m.reset_pending = 1;
    }
    return 0;
}

/* Predicted outputs */
int ssm_expect_host(int h, int64_t cycle, int *scan_en, int *shift_en, int *capture_en,
                    uint32_t *chan_in)
{
    host_t *host;

    if (cycle != m.now || h < 0 || h >= m.num_hosts)
        return -1;
    host = &m.host[h];
    *scan_en = host->scan_en;
    *shift_en = host->shift_en;
    *capture_en = host->capture_en;
    *chan_in = host->chan_in;
    return 0;
}

int ssm_expect_out(int64_t cycle, int *valid, uint64_t *data)
{
    if (cycle != m.now)
        return -1;
    *valid = m.out_valid;
    *data = m.out_data;
    return 0;
}

int ssm_expect_top(int64_t cycle, int *ssn_active, int *done, int *pass, int *fail)
{
    if (cycle != m.now)
        return -1;
    *ssn_active = m.active;
    *done = m.done;
    *pass = m.pass;
    *fail = m.fail;
    return 0;
}

int ssm_expect_result(int h, int64_t cycle, int *finished, int *fail, uint32_t *fail_count,
                      uint32_t *first_pattern, uint32_t *first_shift, uint32_t *first_mask)
{
    host_t *host;

    if (cycle != m.now || h < 0 || h >= m.num_hosts)
        return -1;
    host = &m.host[h];
    *finished = host->finished;
    *fail = host->fail;
    *fail_count = host->fail_count;
    *first_pattern = host->first_pattern;
    *first_shift = host->first_shift;
    *first_mask = host->first_mask;
    return 0;
}

int ssm_expect_compare(int h, int64_t cycle, int64_t *sample, uint32_t *fail_lanes)
{
    host_t *host;

    if (cycle != m.now || h < 0 || h >= m.num_hosts)
        return -1;
    host = &m.host[h];
    *sample = host->compare_now ? host->compare_sample : -1;
    *fail_lanes = host->compare_now ? host->compare_lanes : 0;
    return host->compare_now;
}

uint32_t ssm_status_at(int64_t cycle)
{
    if (cycle != m.now)
        return 0xFFFFFFFFu;
    return (m.busy ? SSM_STATUS_BUSY : 0) | (m.done ? SSM_STATUS_DONE : 0) |
           (m.pass ? SSM_STATUS_PASS : 0) | (m.fail ? SSM_STATUS_FAIL : 0) |
           (m.aborted_flag ? SSM_STATUS_ABORTED : 0) | (m.cfg_err_flag ? SSM_STATUS_CFG_ERR : 0) |
           (m.ignored_flag ? SSM_STATUS_START_IGNORED : 0) | (m.active ? SSM_STATUS_ACTIVE : 0);
}

uint32_t ssm_cfg_error_at(int64_t cycle)
{
    return cycle == m.now ? m.cfg_error : 0xFFFFFFFFu;
}

uint32_t ssm_progress_at(int64_t cycle)
{
    return cycle == m.now ? m.progress : 0xFFFFFFFFu;
}

uint32_t ssm_irq_events(int64_t cycle)
{
    return cycle == m.now ? m.irq_events : 0xFFFFFFFFu;
}

/* Last session */
int ssm_session_state(void)
{
    session_t *s = current();

    return s ? s->state : SSM_STATE_NONE;
}

int64_t ssm_request_cycle(void)
{
    session_t *s = current();

    return s ? s->r : NEVER;
}

int64_t ssm_k_cycle(void)
{
    session_t *s = current();

    return s ? s->k : NEVER;
}

int64_t ssm_b_cycle(void)
{
    session_t *s = current();

    return s && !s->cfg_error && !(s->aborted && s->q + 1 < s->k) ? s->k : NEVER;
}

int64_t ssm_a_cycle(void)
{
    session_t *s = current();

    return s && ssm_b_cycle() != NEVER && !(s->aborted && s->q + 2 <= s->a) ? s->a : NEVER;
}

int64_t ssm_e_cycle(void)
{
    session_t *s = current();

    return s ? s->e : NEVER;
}

int64_t ssm_q_cycle(void)
{
    session_t *s = current();

    return s && s->aborted ? s->q : NEVER;
}

int64_t ssm_idle_cycle(void)
{
    session_t *s = current();

    return s ? s->idle : NEVER;
}

int64_t ssm_words_taken(void)
{
    session_t *s = current();

    return s ? s->words_taken : 0;
}

int ssm_starts_ignored(void)
{
    return m.starts_ignored;
}

/* Cores */
static int valid_host(int h)
{
    return h >= 0 && h < m.num_hosts;
}

int ssm_core_length(int h, int lane, int length)
{
    if (!valid_host(h))
        return -1;
    for (int side = 0; side < 2; side++) {
        if (ssc_set_length(&m.host[h].core[side], lane, length) != 0)
            return -1;
    }
    return 0;
}

void ssm_core_fill(int h, uint32_t seed)
{
    if (!valid_host(h))
        return;
    for (int side = 0; side < 2; side++)
        ssc_fill(&m.host[h].core[side], seed);
}

int ssm_core_stuck(int h, int side, int lane, int position, int value)
{
    if (!valid_host(h) || side < 0 || side > 1)
        return -1;
    return ssc_set_stuck(&m.host[h].core[side], lane, position, value);
}

int ssm_core_bit(int h, int side, int lane, int position)
{
    if (!valid_host(h) || side < 0 || side > 1)
        return -1;
    return ssc_bit(&m.host[h].core[side], lane, position);
}

int ssm_core_differ(int h)
{
    if (!valid_host(h))
        return -1;
    return ssc_differ(&m.host[h].core[SSM_SIDE_DUT], &m.host[h].core[SSM_SIDE_MODEL]);
}

uint32_t ssm_dut_chan_out(int h)
{
    return valid_host(h) ? ssc_chan_out(&m.host[h].core[SSM_SIDE_DUT]) : 0;
}

uint32_t ssm_dut_core(int h, int64_t cycle, int scan_en, int shift_en, int capture_en,
                      uint32_t chan_in)
{
    host_t *host;
    session_t *s = current();
    uint32_t settle = s ? s->cfg.settle : m.staged.settle;
    uint32_t lanes;

    if (!valid_host(h))
        return 0;
    host = &m.host[h];
    if (scan_en && !host->dut_scan_en)
        host->dut_scan_rise = cycle;
    host->dut_scan_en = scan_en;
    if ((shift_en && !scan_en) || (capture_en && scan_en) || (shift_en && capture_en) ||
        (shift_en && cycle < host->dut_scan_rise + (int64_t)settle))
        m.dut_errors++;
    lanes = ssc_chan_out(&host->core[SSM_SIDE_DUT]);
    ssc_clock(&host->core[SSM_SIDE_DUT], shift_en, capture_en,
              chan_in & lane_mask((uint32_t)host->in_lanes));
    return lanes;
}

int ssm_dut_errors(void)
{
    return m.dut_errors;
}

/* Session stream */
static int stream_bit(int64_t j)
{
    return m.stream[j];
}

/* Good-machine samples of host h written as its expected bits; changes made */
static int64_t stream_expect_host(int h, int mask_mode, ssc_core_t *scratch)
{
    const config_t *cfg = &m.stream_cfg;
    uint32_t in_bits = cfg->in_bits[h], out_bits = cfg->out_bits[h];
    int64_t shifts = (int64_t)(cfg->patterns + 1) * cfg->shift_length;
    int64_t changes = 0;

    ssc_copy(scratch, &m.host[h].core[SSM_SIDE_MODEL]);
    ssc_set_stuck(scratch, 0, 0, -1);
    for (int64_t k = 0; k < shifts; k++) {
        int64_t base = (int64_t)packet_of_shift(cfg, k) * cfg->packet_bits + cfg->offset[h];
        uint32_t lanes = 0, sample = ssc_chan_out(scratch);

        for (uint32_t i = 0; i < in_bits; i++)
            lanes |= (uint32_t)stream_bit(base + i) << i;
        ssc_shift(scratch, lanes);
        if (k < (int64_t)cfg->patterns * cfg->shift_length &&
            k % cfg->shift_length == cfg->shift_length - 1) {
            for (uint32_t pulse = 0; pulse < cfg->pulses; pulse++)
                ssc_capture(scratch);
        }
        if (k >= (int64_t)cfg->shift_length) {
            int64_t next = (int64_t)packet_of_shift(cfg, k + 1) * cfg->packet_bits + cfg->offset[h];

            for (uint32_t i = 0; i < out_bits; i++) {
                uint8_t value = (uint8_t)((sample >> i) & 1u);

                changes += m.stream[next + in_bits + i] != value;
                m.stream[next + in_bits + i] = value;
                if (mask_mode == 0) {
                    changes += m.stream[next + in_bits + out_bits + i] != 1;
                    m.stream[next + in_bits + out_bits + i] = 1;
                }
            }
        }
    }
    return changes;
}

int64_t ssm_stream_make(uint32_t seed, int mask_mode)
{
    const config_t *cfg = &m.staged;
    uint64_t state = seed * 0x9E3779B97F4A7C15ull + 1u;
    int64_t bits;
    ssc_core_t scratch;
    int rounds;

    if (check(cfg) != 0)
        return -1;
    bits = total_packets(cfg) * cfg->packet_bits;
    if (bits > MAX_STREAM_BITS)
        return -1;
    m.stream_cfg = *cfg;
    m.stream_words = (bits + m.bus_width - 1) / m.bus_width;
    m.stream_bits = m.stream_words * m.bus_width;
    free(m.stream);
    m.stream = malloc((size_t)m.stream_bits);
    if (!m.stream)
        return -1;
    for (int64_t j = 0; j < m.stream_bits; j++) {
        state ^= state << 13;
        state ^= state >> 7;
        state ^= state << 17;
        m.stream[j] = (uint8_t)(state >> 63);
    }

    /* Repeat until no compare slice changes another host's IN bits */
    for (rounds = 0; rounds < 2 * SSM_MAX_HOSTS + 2; rounds++) {
        int64_t changes = 0;

        for (int h = 0; h < m.num_hosts; h++) {
            if (cfg->mode[h] != SSM_MODE_COMPARE)
                continue;
            if (ssc_init(&scratch, m.host[h].in_lanes, m.host[h].out_lanes) != 0)
                return -1;
            changes += stream_expect_host(h, mask_mode, &scratch);
            ssc_free(&scratch);
        }
        if (changes == 0)
            return m.stream_words;
    }
    return -1;
}

uint64_t ssm_stream_word(int64_t n)
{
    uint64_t word = 0;

    if (!m.stream || n < 0 || n >= m.stream_words)
        return 0;
    for (int b = 0; b < m.bus_width; b++)
        word |= (uint64_t)m.stream[n * m.bus_width + b] << b;
    return word;
}

int ssm_stream_flip(int h, int64_t sample, int lane)
{
    const config_t *cfg = &m.stream_cfg;
    int64_t j;

    if (!m.stream || !valid_host(h) || cfg->mode[h] != SSM_MODE_COMPARE || lane < 0 ||
        (uint32_t)lane >= cfg->out_bits[h] || sample < (int64_t)cfg->shift_length ||
        sample >= (int64_t)(cfg->patterns + 1) * cfg->shift_length)
        return -1;
    j = (int64_t)packet_of_shift(cfg, sample + 1) * cfg->packet_bits + cfg->offset[h] +
        cfg->in_bits[h] + lane;
    m.stream[j] ^= 1u;
    return 0;
}

/* Test hooks */
void ssm_test_preset_count(int h, uint32_t count)
{
    if (!valid_host(h))
        return;
    m.host[h].preset_pending = 1;
    m.host[h].preset_value = count;
}

/* Model errors */
int ssm_model_errors(void)
{
    return m.model_errors;
}

const char *ssm_error_text(void)
{
    return m.error_text;
}
