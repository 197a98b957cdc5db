/* Session control model */
#include "rlb_model.h"

#include <string.h>

#define RESULT_BITS (RLB_STATUS_DONE | RLB_STATUS_PASS | RLB_STATUS_FAIL)
#define SESSION_FLAGS                                                                        \
    (RESULT_BITS | RLB_STATUS_ABORTED | RLB_STATUS_CFG_ERR | RLB_STATUS_SM_SESSION |         \
     RLB_STATUS_SIG_MATCH | RLB_STATUS_SM_MISSED)

struct control {
    /* Start that won arbitration last, and its session */
    int valid;
    int from_sm;
    int64_t request;
    int checked;
    int accepted;
    uint32_t causes;
    int64_t end;
    int match;
    int aborted;
    int64_t abort_request;

    /* Decisions of the last arbitration, visible one cycle later */
    int start_due;
    int ignored_due;
    int missed_due;
    int abort_due;

    /* Registers as they are in the current cycle */
    int64_t cycle;
    uint32_t flags;
    uint32_t cfg_error;
    uint32_t events;
};

static struct control control;

void rlb_model_ctrl_reset(void)
{
    memset(&control, 0, sizeof control);
    control.cycle = -1;
    control.end = -1;
    control.abort_request = -1;
}

int rlb_model_ctrl_busy(int64_t cycle)
{
    int64_t last;

    if (!control.valid || cycle < control.request + 2)
        return 0;

    /* End the busy window in B - 1 of a refusal, E - 1 of a session or Q + 1 of an abort */
    last = control.request + 3;
    if (control.checked && control.accepted)
        last = control.end - 1;
    if (control.aborted && control.abort_request + 1 < last)
        last = control.abort_request + 1;
    return cycle <= last;
}

static void set_result(int pass)
{
    control.flags = (control.flags & ~RESULT_BITS) | RLB_STATUS_DONE |
                    (pass ? RLB_STATUS_PASS : RLB_STATUS_FAIL);
    control.events |= RLB_IRQ_DONE | (pass ? 0 : RLB_IRQ_FAIL);
}

static void show_refusal(void)
{
    control.flags |= RLB_STATUS_CFG_ERR;
    control.cfg_error = control.causes;
    control.events |= RLB_IRQ_CFG_ERR;
}

int rlb_model_ctrl_claim(void)
{
    return control.valid && (control.from_sm || (control.flags & RLB_STATUS_SM_MISSED));
}

/* Apply what the earlier cycles decided for this one */
static void show_cycle(int64_t cycle)
{
    int64_t begin = control.request + 4;

    control.events = 0;

    /* Clear the result and the session flags from R + 2 of a start that won */
    if (control.start_due) {
        control.flags &= ~SESSION_FLAGS;
        control.cfg_error = 0;
        if (control.from_sm)
            control.flags |= RLB_STATUS_SM_SESSION;
    }

    /* Show ignored starts in their R + 2 */
    if (control.ignored_due)
        control.events |= RLB_IRQ_START_IGNORED;
    if (control.missed_due)
        control.flags |= RLB_STATUS_SM_MISSED;

    /* End an aborted session in Q + 2, with done and fail when the safety manager has a claim */
    if (control.abort_due) {
        control.flags |= RLB_STATUS_ABORTED;
        control.events |= RLB_IRQ_ABORT;
        if (control.checked && !control.accepted && cycle == begin)
            show_refusal();
        if (rlb_model_ctrl_claim())
            set_result(0);
    } else if (control.valid && control.checked && !control.aborted) {
        if (!control.accepted && cycle == begin) {
            show_refusal();
            set_result(0);
        } else if (control.accepted && cycle == control.end) {
            if (control.match)
                control.flags |= RLB_STATUS_SIG_MATCH;
            set_result(control.match && !(control.flags & RLB_STATUS_SM_MISSED));
        }
    }

    control.start_due = 0;
    control.ignored_due = 0;
    control.missed_due = 0;
    control.abort_due = 0;
}

/* Arbitrate the requests of the cycle before: abort first, then sm_start, then the APB start */
static unsigned arbitrate(int64_t cycle, unsigned requests)
{
    int abort = (requests & RLB_REQ_ABORT) != 0;
    int sm_start = (requests & RLB_REQ_SM_START) != 0;
    int apb_start = (requests & RLB_REQ_APB_START) != 0;
    int busy = rlb_model_ctrl_busy(cycle);
    unsigned outcome = 0;

    if (abort && busy) {
        control.aborted = 1;
        control.abort_request = cycle - 1;
        control.abort_due = 1;
        outcome |= RLB_ARB_ABORT;
    } else if (abort) {
        outcome |= RLB_ARB_IDLE_ABORT;
    }

    /* Ignore every start while busy, and count an ignored sm_start against the session */
    if (!sm_start && !apb_start)
        return outcome;
    if (busy) {
        control.ignored_due = 1;
        outcome |= RLB_ARB_IGNORED;
        if (sm_start) {
            control.missed_due = 1;
            outcome |= RLB_ARB_SM_MISSED;
        }
        return outcome;
    }
    if (sm_start && apb_start) {
        control.ignored_due = 1;
        outcome |= RLB_ARB_IGNORED;
    }

    /* Open the session of the winning start */
    control.valid = 1;
    control.from_sm = sm_start;
    control.request = cycle - 1;
    control.checked = 0;
    control.accepted = 0;
    control.causes = 0;
    control.end = -1;
    control.match = 0;
    control.aborted = 0;
    control.abort_request = -1;
    control.start_due = 1;
    return outcome | RLB_ARB_START | (sm_start ? RLB_ARB_FROM_SM : 0);
}

unsigned rlb_model_ctrl_cycle(int64_t cycle, unsigned requests)
{
    control.cycle = cycle;
    show_cycle(cycle);
    return arbitrate(cycle, requests);
}

void rlb_model_ctrl_check(uint32_t causes, int64_t end_cycle)
{
    control.checked = 1;
    control.causes = causes;
    control.accepted = causes == 0;
    control.end = control.accepted ? end_cycle : -1;
}

void rlb_model_ctrl_set_match(int match)
{
    control.match = match != 0;
}

uint32_t rlb_model_ctrl_status(void)
{
    return control.flags | (rlb_model_ctrl_busy(control.cycle) ? RLB_STATUS_BUSY : 0);
}

uint32_t rlb_model_ctrl_cfg_error(void)
{
    return control.cfg_error;
}

uint32_t rlb_model_ctrl_events(void)
{
    return control.events;
}
