/* Streaming-scan network reference model */
#ifndef RLB_SSN_MODEL_H
#define RLB_SSN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Build limits */
#define SSM_MAX_HOSTS 16
#define SSM_MAX_LANES 32
#define SSM_MAX_BUS_WIDTH 64
#define SSM_MAX_HOP_STAGES 2
#define SSM_PACKET_LIMIT 4096
#define SSM_INPUT_LATENCY 1
#define SSM_HOST_LATENCY 4

/* Model sides of a core */
#define SSM_SIDE_DUT 0
#define SSM_SIDE_MODEL 1

/* Host modes */
#define SSM_MODE_OFF 0
#define SSM_MODE_UNLOAD 1
#define SSM_MODE_COMPARE 2

/* Session states */
#define SSM_STATE_NONE 0
#define SSM_STATE_CHECKING 1
#define SSM_STATE_REFUSED 2
#define SSM_STATE_RUNNING 3
#define SSM_STATE_ENDED 4
#define SSM_STATE_ABORTED 5

/* CFG_ERROR bits */
#define SSM_ERR_NO_HOST (1u << 0)
#define SSM_ERR_PACKET_BITS (1u << 1)
#define SSM_ERR_SLICE_END (1u << 2)
#define SSM_ERR_LANES (1u << 3)
#define SSM_ERR_SHIFT_LENGTH (1u << 4)
#define SSM_ERR_PATTERNS (1u << 5)
#define SSM_ERR_SETTLE (1u << 6)
#define SSM_ERR_PULSES (1u << 7)
#define SSM_ERR_WINDOW (1u << 8)
#define SSM_ERR_OVERLAP (1u << 9)
#define SSM_ERR_MODE (1u << 10)

/* STATUS bits */
#define SSM_STATUS_BUSY (1u << 0)
#define SSM_STATUS_DONE (1u << 1)
#define SSM_STATUS_PASS (1u << 2)
#define SSM_STATUS_FAIL (1u << 3)
#define SSM_STATUS_ABORTED (1u << 4)
#define SSM_STATUS_CFG_ERR (1u << 5)
#define SSM_STATUS_START_IGNORED (1u << 6)
#define SSM_STATUS_ACTIVE (1u << 7)

/* IRQ_STATUS bits */
#define SSM_IRQ_DONE (1u << 0)
#define SSM_IRQ_FAIL (1u << 1)
#define SSM_IRQ_ABORT (1u << 2)
#define SSM_IRQ_CFG_ERR (1u << 3)
#define SSM_IRQ_START_IGNORED (1u << 4)

/* Build, every call resets the model and both sides of every core */
int ssm_build(int bus_width, int num_hosts, int max_packet_bits); /* hosts of 1 lane and no hop; 0 or -1 */
int ssm_host(int h, int in_lanes, int out_lanes, int hop_stages); /* build lanes of host h; 0 or -1 */
int ssm_network_latency(void);                  /* NETWORK_LATENCY */
int ssm_host_delay(int h);                      /* D(h) */

/* Shadow configuration of the next session, register field values */
void ssm_set_session(uint32_t packet_bits, uint32_t shift_length, uint32_t capture_packets,
                     uint32_t patterns, uint32_t settle, uint32_t pulses);
void ssm_set_host(int h, uint32_t mode, uint32_t offset, uint32_t in_bits, uint32_t out_bits);
uint32_t ssm_cfg_check(void);                   /* CFG_ERROR that a start with this configuration gives */
int ssm_window(void);                           /* WINDOW of the configuration */
int ssm_slice_bits(int h);                      /* SLICE_BITS of host h */
int64_t ssm_total_packets(void);                /* T */
int64_t ssm_total_words(void);                  /* ceil(T * PACKET_BITS / BW) */

/*
 * Cycles. The testbench calls ssm_cycle once for every clock cycle, in order,
 * with rst_n and the ssn_in pins of that cycle. The call first computes every
 * predicted output of that cycle, which depends only on earlier cycles, then
 * takes the inputs. A CTRL write is reported with its decision cycle before
 * ssm_cycle of the next cycle, and is arbitrated there with the configuration
 * set at that time.
 *
 * A cycle with rst_n low still predicts the outputs of the flops of the cycle
 * before. Its reset is applied at the start of the next ssm_cycle call, so the
 * session queries show the interrupted session until then. A CTRL write whose
 * decision or completion cycle has rst_n low is dropped.
 */
int ssm_cycle(int64_t cycle, int rst_n, uint64_t in_data, int in_valid); /* 0 or -1 */
void ssm_ctrl_write(int64_t cycle, int start, int abort); /* CTRL write with this decision cycle */

/* Predicted outputs of the cycle of the last ssm_cycle call; 0, or -1 for another cycle */
int ssm_expect_host(int h, int64_t cycle, int *scan_en, int *shift_en, int *capture_en,
                    uint32_t *chan_in);
int ssm_expect_out(int64_t cycle, int *valid, uint64_t *data); /* data undefined while valid is low */
int ssm_expect_top(int64_t cycle, int *ssn_active, int *done, int *pass, int *fail);
int ssm_expect_result(int h, int64_t cycle, int *finished, int *fail, uint32_t *fail_count,
                      uint32_t *first_pattern, uint32_t *first_shift, uint32_t *first_mask);
int ssm_expect_compare(int h, int64_t cycle, int64_t *sample, uint32_t *fail_lanes); /* 1 when a compare of sample shows in this cycle */
/* Registers in the cycle of the last ssm_cycle call, all ones for another cycle */
uint32_t ssm_status_at(int64_t cycle);          /* STATUS */
uint32_t ssm_cfg_error_at(int64_t cycle);       /* CFG_ERROR */
uint32_t ssm_progress_at(int64_t cycle);        /* PROGRESS */
uint32_t ssm_irq_events(int64_t cycle);         /* IRQ_STATUS bits whose event shows in this cycle */

/* Last session, -1 where a cycle does not exist or is not known yet */
int ssm_session_state(void);                    /* SSM_STATE_* */
int64_t ssm_request_cycle(void);                /* R of the last accepted start */
int64_t ssm_k_cycle(void);                      /* K */
int64_t ssm_b_cycle(void);                      /* B, accepted starts only */
int64_t ssm_a_cycle(void);                      /* A */
int64_t ssm_e_cycle(void);                      /* E */
int64_t ssm_q_cycle(void);                      /* Q of the abort that acted */
int64_t ssm_idle_cycle(void);                   /* first cycle in which BUSY is low again */
int64_t ssm_words_taken(void);                  /* session words that have entered */
int ssm_starts_ignored(void);                   /* since the build */

/* Cores, one per host on each side, both sides alike unless said */
/* Chain length of a lane, 1 to 4,096, contents zero. A chain of an active host longer than
   SHIFT_LENGTH is a model error when the start is accepted. */
int ssm_core_length(int h, int lane, int length);
void ssm_core_fill(int h, uint32_t seed);       /* contents and capture seed */
int ssm_core_stuck(int h, int side, int lane, int position, int value); /* value -1 removes */
int ssm_core_bit(int h, int side, int lane, int position);
int ssm_core_differ(int h);                     /* flops in which the sides differ */
uint32_t ssm_dut_chan_out(int h);               /* chan_out of the DUT-side core now */
uint32_t ssm_dut_core(int h, int64_t cycle, int scan_en, int shift_en, int capture_en,
                      uint32_t chan_in);        /* DUT pins of one cycle: chan_out of that cycle, then the clock */
int ssm_dut_errors(void);                       /* DUT-side core pulses against the core-side contract */

/*
 * Stream of one session for the current configuration: random bits, with the
 * expected bits of every compare host set to the good-machine samples of a
 * fault-free copy of its model-side core as it is now, and mask bits all set
 * (mask_mode 0) or random (1). Returns the number of words, or -1.
 */
int64_t ssm_stream_make(uint32_t seed, int mask_mode);
uint64_t ssm_stream_word(int64_t n);
int ssm_stream_flip(int h, int64_t sample, int lane); /* invert one expected bit of a sample; 0 or -1 */

/* Test hooks */
void ssm_test_preset_count(int h, uint32_t count); /* FAIL_COUNT from the next cycle */

/* Model errors */
int ssm_model_errors(void);
const char *ssm_error_text(void);

#ifdef __cplusplus
}
#endif

#endif
