/* Vulpecula-TRG reference model */

#ifndef VT_MODEL_H
#define VT_MODEL_H

#include <stdint.h>

#if defined(__has_include)
#if __has_include("svdpi.h")
#include "svdpi.h"
#define VT_MODEL_HAVE_SVDPI 1
#endif
#endif
#ifndef VT_MODEL_HAVE_SVDPI
typedef uint32_t svBitVecVal;
#endif

#ifdef __cplusplus
extern "C" {
#endif

/* Build and reset */
void vt_model_init(int small_build);
void vt_model_reset(void);

/* One call per tick, tick 0 first */
int vt_model_step(const svBitVecVal *lines, int pps, int fe_busy, int acc_last_hs, int rec_last_hs);

/* Calorimeter sample captured on the next tick, given before that tick's step */
void vt_model_cal_capture(int sum, int parity);

/*
 * The same, for a sample that may instead be captured on the tick after
 * (late) or lost at a reset (lossy). The model keeps a state for each
 * outcome until a read or irq_o rules the others out.
 */
void vt_model_cal_capture_open(int sum, int parity, int late, int lossy);

/* States kept, the open samples that the first took late and lost, and samples whose outcome a reset hid */
int vt_model_cal_branches(void);
long long vt_model_cal_late(void);
long long vt_model_cal_lost(void);
long long vt_model_cal_unresolved(void);

/* APB transfers on their access tick, after the step of that tick */
int vt_model_apb_write(int addr, unsigned data, int strb);
int vt_model_apb_read(int addr, unsigned *data);

/* Expected stream contents in order */
int vt_model_pop_msg(svBitVecVal *beat0, svBitVecVal *beat1, svBitVecVal *beat2);
int vt_model_pop_rec(svBitVecVal *record);

/* Messages routed to the link, in sequence order, from their accept tick. Returns the route, or 0 */
int vt_model_pop_link(svBitVecVal *beat0, svBitVecVal *beat1, svBitVecVal *beat2);

/*
 * A SpaceWire event seen at the pins or in the peer, on a tick from first
 * to last, with the event codes of the register header (VT_SPW_DISCONNECT
 * to VT_SPW_CREDIT_TIMEOUT). Abandons the model finds itself.
 */
void vt_model_spw_event(int kind, long long first, long long last);

/* A whole packet of message seq, whose EOP's last bit was first on the pins on tick eop */
void vt_model_spw_packet(unsigned seq, long long eop);

/* The link left Run on a tick from first to last */
void vt_model_spw_down(long long first, long long last);

/* Sequence number of the message the link sends next, and of the next message abandoned, or -1 */
long long vt_model_spw_next(void);
long long vt_model_spw_abandoned(void);

/*
 * Time codes the node sent, given before tick f + 3: k and f are the ticks
 * on which the port's first synchronizer flop first holds the last bit of
 * the code's data character and the flag of the next character, parity_ok
 * the parity of that next character, and in_run whether the link is in Run
 * from the code to f + 3.
 */
void vt_model_spw_tc_received(int code, long long k, long long f, int parity_ok, int in_run);

/*
 * Time codes the port sent, whose ESC shows its first bit on the pins on
 * tick pins, with code -1 when the pins fell before its data bits. A unit
 * that began with an ESC on tick pins and was cut before its second
 * character's flag is told by vt_model_spw_tc_cut.
 */
void vt_model_spw_tc_sent(int code, long long pins);
void vt_model_spw_tc_cut(long long pins);

/* The link entered (in_run 1) or left Run on a tick from first to last, for the codes that wait */
void vt_model_spw_tc_run(int in_run, long long first, long long last);

/*
 * Codes of the transmit side so far by outcome (0 sent, 1 lost, 2 either,
 * 3 waiting), with 4 the count reads not yet judged and 5 the codes cut
 * by a link exit that no read has yet shown as sent or lost, and the
 * longest wait from a strobe to the pins with the bound of that code
 */
long long vt_model_spw_tc_codes(int outcome);
void vt_model_spw_tc_wait(long long *longest, long long *bound);

/* Tick of the last strobe, and 1 when it came from the flywheel */
int vt_model_spw_tc_strobe(long long *tick);

/*
 * APB setup phase on tick setup, given before the step of that tick, with
 * setup -1 for one that falls before tick 0. The access starts on that
 * tick when the register block is free and the RMAP target does not go
 * first, or else on the first tick on which the block is free, and is
 * still answered through vt_model_apb_read or vt_model_apb_write on its
 * pready tick. Without these calls the model takes every APB access as
 * started on time, which holds only while the target makes no access.
 */
void vt_model_apb_setup(long long setup, int write, int addr);

/* Tick on which the last APB access set up starts, or -1 while it waits */
long long vt_model_apb_start(void);

/*
 * Bytes ahead of the 24 of a message in a packet that the port starts on
 * tick start: the address byte and the protocol identifier of SPW_CTRL as
 * it reads on that tick, each when enabled. Returns their number (0 to 2),
 * with the first in bits 7:0 and the second in bits 15:8 of head.
 */
int vt_model_spw_head(long long start, int *head);

/*
 * RMAP target. Characters the node sent and the port took, in order: kind
 * 0 a data character, 1 EOP, 2 EEP, with k the tick on which the port's
 * first synchronizer flop first holds the character's last bit. The port
 * queues it on k + 2 and the target can read it from k + 3, so it is given
 * before the step of tick k + 3. The EEP that the port queues for a packet
 * cut by the link's exit from Run is added by the model from
 * vt_model_spw_down, and the events that follow from it are bounded by
 * that call's span.
 */
void vt_model_rmap_char(int kind, int data, long long k);

/*
 * Next reply the node must receive, given once from the step of the tick
 * on which it is ready (the tick from which vt_rmap offers it). Returns its
 * length in bytes without the EOP, or -1 when none is ready. ready is the
 * ready tick and earliest the first tick on which it could count as sent.
 * The bytes are read with vt_model_rmap_reply_byte, index 0 first.
 */
int vt_model_rmap_reply(long long *ready, long long *earliest);
int vt_model_rmap_reply_byte(int index);

/*
 * The oldest reply not yet ended counted as sent on tick pins, the first
 * tick on which the pins carry the second bit of the character after its
 * EOP. A reply is dropped when the link enable is clear or the link left
 * Run (vt_model_spw_down) before it counts as sent, which the model finds
 * itself. A sent tick inside a later exit's span leaves the reply sent or
 * dropped until a read of RMAP_COUNT2 shows which.
 */
void vt_model_rmap_reply_sent(long long pins);

/*
 * The tick from which an RMAP write clears the link enable (the tick after
 * its command ends), each such clear once from the end tick, or -1
 */
long long vt_model_rmap_link_clear(void);

/*
 * Target state, for coverage and checks: 0 commands ended, 1 with status 0,
 * 2 header errors, 3 packets discarded, 4 replies sent, 5 replies dropped,
 * 6 word accesses, 7 characters read, 8 receive queue level (characters
 * written and not read) on the tick of the last step, 9 status of the last
 * command ended, 10 its transaction identifier, 11 its end tick, 12 APB
 * accesses that waited for the target, 13 replies whose outcome a read
 * has yet to show
 */
long long vt_model_rmap_state(int what);

/* CRC-8 of RMAP: one byte into crc, and a byte string from register 0 */
int vt_model_rmap_crc8_byte(int crc, int data);
uint8_t vt_model_rmap_crc8(const uint8_t *bytes, unsigned length);

/* Expected tower_read_o on the tick of the last step */
unsigned vt_model_tower_read(void);

/*
 * Tick count deposited by a testbench: it reads value on tick tick and
 * counts on from there, in every register, capture, message and record.
 * Given from the step of that tick, before the next step, on a tick that
 * captures no count.
 */
void vt_model_time_preset(long long tick, unsigned long long value);

/* Checks of values whose tick is bounded: irq_o (bit 0 must, bit 1 may), the last read, model messages */
int vt_model_irq(void);
int vt_model_irq_check(int level);
int vt_model_read_check(int address, unsigned seen);
int vt_model_bounded_reads(void);
const char *vt_model_allowed(void);
const char *vt_model_error(void);

/* Introspection */
unsigned long long vt_model_tick(void);
int vt_model_epoch(void);
int vt_model_window_open(void);
int vt_model_lock_refusal(int address, int strb);
unsigned vt_model_counter(int set, int index);

/* Plain active word (below 0x100) in use on an earlier tick. The last 32 ticks are always kept. */
unsigned vt_model_active_word_at(int address, long long tick);

/* Building blocks, also used by the self-test */
uint32_t vt_model_crc32(uint32_t crc, const uint8_t *bytes, unsigned length);
uint32_t vt_model_secded_check(uint32_t data);
int vt_model_secded_decode(uint32_t data, uint32_t check, uint32_t *corrected);
uint32_t vt_model_image_crc(int image);
int vt_model_image_words(void);
int vt_model_ecc_words(void);
uint32_t vt_model_image_word(int image, int address);
uint32_t vt_model_image_check(int image, int address);
int vt_model_distance_class(int tower_a, int tower_b);
int vt_model_filter_class(unsigned towers, uint64_t first_pairs, const uint32_t *limits);

#ifdef __cplusplus
}
#endif

#endif
