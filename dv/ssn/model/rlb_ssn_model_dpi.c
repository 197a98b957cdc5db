/* Streaming-scan network reference model DPI-C layer */
#include "svdpi.h"

#include "rlb_ssn_model.h"

/* Build */
int ssm_dpi_build(int bus_width, int num_hosts, int max_packet_bits)
{
    return ssm_build(bus_width, num_hosts, max_packet_bits);
}

int ssm_dpi_host(int h, int in_lanes, int out_lanes, int hop_stages)
{
    return ssm_host(h, in_lanes, out_lanes, hop_stages);
}

int ssm_dpi_network_latency(void)
{
    return ssm_network_latency();
}

int ssm_dpi_host_delay(int h)
{
    return ssm_host_delay(h);
}

/* Configuration */
void ssm_dpi_set_session(int packet_bits, int shift_length, int capture_packets, int patterns,
                         int settle, int pulses)
{
    ssm_set_session((uint32_t)packet_bits, (uint32_t)shift_length, (uint32_t)capture_packets,
                    (uint32_t)patterns, (uint32_t)settle, (uint32_t)pulses);
}

void ssm_dpi_set_host(int h, int mode, int offset, int in_bits, int out_bits)
{
    ssm_set_host(h, (uint32_t)mode, (uint32_t)offset, (uint32_t)in_bits, (uint32_t)out_bits);
}

int ssm_dpi_cfg_check(void)
{
    return (int)ssm_cfg_check();
}

int ssm_dpi_window(void)
{
    return ssm_window();
}

int ssm_dpi_slice_bits(int h)
{
    return ssm_slice_bits(h);
}

long long ssm_dpi_total_packets(void)
{
    return (long long)ssm_total_packets();
}

long long ssm_dpi_total_words(void)
{
    return (long long)ssm_total_words();
}

/* Cycles */
int ssm_dpi_cycle(long long cycle, int rst_n, long long in_data, int in_valid)
{
    return ssm_cycle((int64_t)cycle, rst_n, (uint64_t)in_data, in_valid);
}

void ssm_dpi_ctrl_write(long long cycle, int start, int abort)
{
    ssm_ctrl_write((int64_t)cycle, start, abort);
}

/* Predicted outputs */
int ssm_dpi_expect_host(int h, long long cycle, int *scan_en, int *shift_en, int *capture_en,
                        int *chan_in)
{
    uint32_t lanes = 0;
    int result = ssm_expect_host(h, (int64_t)cycle, scan_en, shift_en, capture_en, &lanes);

    *chan_in = (int)lanes;
    return result;
}

int ssm_dpi_expect_out(long long cycle, int *valid, long long *data)
{
    uint64_t word = 0;
    int result = ssm_expect_out((int64_t)cycle, valid, &word);

    *data = (long long)word;
    return result;
}

int ssm_dpi_expect_top(long long cycle, int *ssn_active, int *done, int *pass, int *fail)
{
    return ssm_expect_top((int64_t)cycle, ssn_active, done, pass, fail);
}

int ssm_dpi_expect_result(int h, long long cycle, int *finished, int *fail, int *fail_count,
                          int *first_pattern, int *first_shift, int *first_mask)
{
    uint32_t count = 0, pattern = 0, shift = 0, mask = 0;
    int result = ssm_expect_result(h, (int64_t)cycle, finished, fail, &count, &pattern, &shift,
                                   &mask);

    *fail_count = (int)count;
    *first_pattern = (int)pattern;
    *first_shift = (int)shift;
    *first_mask = (int)mask;
    return result;
}

int ssm_dpi_expect_compare(int h, long long cycle, long long *sample, int *fail_lanes)
{
    int64_t index = -1;
    uint32_t lanes = 0;
    int result = ssm_expect_compare(h, (int64_t)cycle, &index, &lanes);

    *sample = (long long)index;
    *fail_lanes = (int)lanes;
    return result;
}

int ssm_dpi_status_at(long long cycle)
{
    return (int)ssm_status_at((int64_t)cycle);
}

int ssm_dpi_cfg_error_at(long long cycle)
{
    return (int)ssm_cfg_error_at((int64_t)cycle);
}

int ssm_dpi_progress_at(long long cycle)
{
    return (int)ssm_progress_at((int64_t)cycle);
}

int ssm_dpi_irq_events(long long cycle)
{
    return (int)ssm_irq_events((int64_t)cycle);
}

/* Last session */
int ssm_dpi_session_state(void)
{
    return ssm_session_state();
}

long long ssm_dpi_request_cycle(void)
{
    return (long long)ssm_request_cycle();
}

long long ssm_dpi_k_cycle(void)
{
    return (long long)ssm_k_cycle();
}

long long ssm_dpi_b_cycle(void)
{
    return (long long)ssm_b_cycle();
}

long long ssm_dpi_a_cycle(void)
{
    return (long long)ssm_a_cycle();
}

long long ssm_dpi_e_cycle(void)
{
    return (long long)ssm_e_cycle();
}

long long ssm_dpi_q_cycle(void)
{
    return (long long)ssm_q_cycle();
}

long long ssm_dpi_idle_cycle(void)
{
    return (long long)ssm_idle_cycle();
}

long long ssm_dpi_words_taken(void)
{
    return (long long)ssm_words_taken();
}

int ssm_dpi_starts_ignored(void)
{
    return ssm_starts_ignored();
}

/* Cores */
int ssm_dpi_core_length(int h, int lane, int length)
{
    return ssm_core_length(h, lane, length);
}

void ssm_dpi_core_fill(int h, int seed)
{
    ssm_core_fill(h, (uint32_t)seed);
}

int ssm_dpi_core_stuck(int h, int side, int lane, int position, int value)
{
    return ssm_core_stuck(h, side, lane, position, value);
}

int ssm_dpi_core_bit(int h, int side, int lane, int position)
{
    return ssm_core_bit(h, side, lane, position);
}

int ssm_dpi_core_differ(int h)
{
    return ssm_core_differ(h);
}

int ssm_dpi_dut_chan_out(int h)
{
    return (int)ssm_dut_chan_out(h);
}

int ssm_dpi_dut_core(int h, long long cycle, int scan_en, int shift_en, int capture_en, int chan_in)
{
    return (int)ssm_dut_core(h, (int64_t)cycle, scan_en, shift_en, capture_en, (uint32_t)chan_in);
}

int ssm_dpi_dut_errors(void)
{
    return ssm_dut_errors();
}

/* Session stream */
long long ssm_dpi_stream_make(int seed, int mask_mode)
{
    return (long long)ssm_stream_make((uint32_t)seed, mask_mode);
}

long long ssm_dpi_stream_word(long long n)
{
    return (long long)ssm_stream_word((int64_t)n);
}

int ssm_dpi_stream_flip(int h, long long sample, int lane)
{
    return ssm_stream_flip(h, (int64_t)sample, lane);
}

/* Test hooks */
void ssm_dpi_test_preset_count(int h, int count)
{
    ssm_test_preset_count(h, (uint32_t)count);
}

/* Model errors */
int ssm_dpi_model_errors(void)
{
    return ssm_model_errors();
}

const char *ssm_dpi_error_text(void)
{
    return ssm_error_text();
}
