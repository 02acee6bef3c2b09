/* Lunel-LBIST register map, word addresses on the register bus */
#ifndef LNL_REGS_H
#define LNL_REGS_H

/* Byte offset of a word register on APB (in-field build) */
#define LNL_REG_BYTE(word) ((word) * 4u)

/* Identification, control and status */
#define LNL_REG_ID 0x000u
#define LNL_REG_CTRL 0x001u
#define LNL_REG_STATUS 0x002u
#define LNL_REG_CYCLES_LO 0x004u
#define LNL_REG_CYCLES_HI 0x005u
#define LNL_REG_PATTERNS 0x006u
#define LNL_REG_STALLS 0x007u
#define LNL_REG_LBIST 0x008u
#define LNL_REG_SE_TIMING 0x009u
#define LNL_REG_WATCHDOG 0x00Au
#define LNL_REG_SHIFTS 0x00Bu
#define LNL_REG_LBIST_SEED_LO 0x00Cu
#define LNL_REG_LBIST_SEED_HI 0x00Du
#define LNL_REG_STREAM_SEED_LO 0x00Eu
#define LNL_REG_STREAM_SEED_HI 0x00Fu
#define LNL_REG_GOLDEN_LBIST_LO 0x010u
#define LNL_REG_GOLDEN_LBIST_HI 0x011u
#define LNL_REG_GOLDEN_FINAL_LO 0x012u
#define LNL_REG_GOLDEN_FINAL_HI 0x013u
#define LNL_REG_MISR_LO 0x014u
#define LNL_REG_MISR_HI 0x015u
#define LNL_REG_LBIST_MISR_LO 0x016u
#define LNL_REG_LBIST_MISR_HI 0x017u
#define LNL_REG_STATIC_MASK(i) (0x018u + (i)) /* chains 32i to 32i + 31 */
#define LNL_REG_DESC(i) (0x020u + (i))        /* capture descriptors 0 to 15 */
#define LNL_REG_FAIL_LOG0 0x030u
#define LNL_REG_FAIL_LOG1 0x031u
#define LNL_REG_FAIL_LOG_STATUS 0x032u
#define LNL_REG_VERSION 0x03Fu
#define LNL_REG_PROFILE_CTRL 0x040u
#define LNL_REG_PROFILE_STATUS 0x041u
#define LNL_REG_CHAIN_POLARITY(i) (0x060u + (i)) /* chains 32i to 32i + 31 */
#define LNL_REG_TP_TABLE(k) (0x068u + (k))        /* test-point entries 0 to 7 */
#define LNL_REG_TP_CTRL 0x070u
#define LNL_REG_TP_STATUS 0x071u

/* Word and bit of chain c in STATIC_MASK and CHAIN_POLARITY */
#define LNL_CHAIN_WORD(c) ((c) >> 5)
#define LNL_CHAIN_BIT(c) (1u << ((c) & 31u))

/* Stream reader and interrupt, in-field build only */
#define LNL_REG_STREAM_BASE_LO 0x050u
#define LNL_REG_STREAM_BASE_HI 0x051u
#define LNL_REG_STREAM_WORDS 0x052u
#define LNL_REG_STREAM_BURST 0x053u
#define LNL_REG_STREAM_TIMING 0x054u
#define LNL_REG_STREAM_DRAIN 0x055u
#define LNL_REG_STREAM_STATUS 0x056u
#define LNL_REG_BUS_ERROR_LO 0x057u
#define LNL_REG_BUS_ERROR_HI 0x058u
#define LNL_REG_IRQ_ENABLE 0x05Cu
#define LNL_REG_IRQ_STATUS 0x05Du

/* Profile shadow bank */
#define LNL_REG_PROF_LEN_COUNT(i) (0x080u + (i)) /* lengths 4i + 1 to 4i + 4 */
#define LNL_REG_PROF_CELL(i) (0x088u + (i))      /* cells 4i to 4i + 3 */
#define LNL_REG_PROF_FAIL 0x090u
#define LNL_REG_PROF_GEOMETRY 0x091u
#define LNL_REG_PROF_LOG2_LEN(i) (0x098u + (i)) /* entries 8i to 8i + 7 */
#define LNL_REG_PROF_DICT(i) (0x0A0u + (i))     /* bytes 4i to 4i + 3 */

#define LNL_ID_VALUE 0x4C4E4C31u
#define LNL_IDCODE_VALUE 0x1A4E1C01u

/* VERSION, release 1.4. The IDCODE version field (bits 31:28) holds the major
   number only, so IDCODE is that of release 1.0 */
#define LNL_VERSION_MAJOR(v) (((v) >> 16) & 0xFFFFu)
#define LNL_VERSION_MINOR(v) ((v) & 0xFFFFu)
#define LNL_VERSION_VALUE 0x00010004u

/* CTRL */
#define LNL_CTRL_START (1u << 0)
#define LNL_CTRL_ABORT (1u << 1)
#define LNL_CTRL_CLEAR (1u << 2)
#define LNL_CTRL_FAIL_LOG_POP (1u << 3)

/* STATUS */
#define LNL_STATUS_ARMED (1u << 0)
#define LNL_STATUS_RUNNING (1u << 1)
#define LNL_STATUS_DONE (1u << 2)
#define LNL_STATUS_PASS (1u << 3)
#define LNL_STATUS_FAIL (1u << 4)
#define LNL_STATUS_ERROR(s) (((s) >> 8) & 0xFu)
#define LNL_STATUS_LBIST_MATCH (1u << 12)
#define LNL_STATUS_FINAL_MATCH (1u << 13)

/* Error codes */
#define LNL_ERROR_NONE 0u
#define LNL_ERROR_FRAMING 1u
#define LNL_ERROR_PROFILE 2u
#define LNL_ERROR_BUS 3u
#define LNL_ERROR_UNDERRUN 4u
#define LNL_ERROR_TIMEOUT 5u
#define LNL_ERROR_ABORT 6u

/* LBIST. OR in LNL_LBIST_HOLD for a hold rate k above 0 and LNL_LBIST_ONLY for
   a session without a stream phase. Bits 23 and 30 are unused */
#define LNL_LBIST(patterns, tap, inverted, capture_code)                    \
  (((patterns) & 0xFFFFu) | (((tap) & 0x3Fu) << 16) | (((inverted) & 1u) << 22) | \
   (((capture_code) & 0xFu) << 24))
#define LNL_LBIST_HOLD(k) (((k) & 0x3u) << 28)
#define LNL_LBIST_HOLD_OF(v) (((v) >> 28) & 0x3u)
#define LNL_LBIST_HOLD_MAX 3u
#define LNL_LBIST_ONLY (1u << 31)

/* SE_TIMING, setup and hold 4 to 64 cycles. OR in LNL_SE_TIMING_PIPE for the
   scan-enable pipeline stages of the integrated part, 0 to LNL_SE_PIPE_MAX */
#define LNL_SE_TIMING(setup, hold) (((setup) & 0x7Fu) | (((hold) & 0x7Fu) << 8))
#define LNL_SE_TIMING_PIPE(stages) (((stages) & 0x7u) << 16)
#define LNL_SE_TIMING_PIPE_OF(v) (((v) >> 16) & 0x7u)
#define LNL_SE_PIPE_MAX 4u
#define LNL_SE_TIMING_RESET 0x00000404u

/* Capture descriptor */
#define LNL_DESC_LOC 0u
#define LNL_DESC_LOS 1u
#define LNL_DESC(mode, domain_en, pulses_m1, order, gap)                   \
  (((mode) & 1u) | (((domain_en) & 0xFu) << 1) | (((pulses_m1) & 0xFFu) << 5) | \
   (((order) & 0xFFu) << 13) | (((gap) & 0xFu) << 21))
#define LNL_DESC_RESET 0x001C801Eu

/* FAIL_LOG0, FAIL_LOG1, FAIL_LOG_STATUS. FAIL_LOG0 and FAIL_LOG1 show the
   oldest entry, with the pattern number modulo 65,536, and read all zero while
   the log holds no entry (after a core reset and after the last pop) */
#define LNL_FAIL_LOG0_MISMATCH(v) ((v) & 0xFFFFu)
#define LNL_FAIL_LOG0_SHIFT(v) (((v) >> 16) & 0x3FFu)
#define LNL_FAIL_LOG0_VALID (1u << 31)
#define LNL_FAIL_LOG1_PATTERN(v) ((v) & 0xFFFFu)
#define LNL_FAIL_LOG1_PASS(v) (((v) >> 16) & 0xFu)
#define LNL_FAIL_LOG1_DIAGNOSE (1u << 20)
#define LNL_FAIL_LOG_ENTRIES(v) ((v) & 0x1Fu)
#define LNL_FAIL_LOG_OVERFLOW (1u << 8)
#define LNL_FAIL_LOG_DROPPED(v) (((v) >> 16) & 0xFFFFu)

/* Diagnosis patterns: passes for a chain count, and the chain and cell that a
   diagnosis entry names from its pass, mismatch bit and unload shift */
#define LNL_DIAG_PASSES(chain_count) (((chain_count) + 15u) >> 4)
#define LNL_DIAG_CHAIN(pass, output) (((pass) << 4) + (output))
#define LNL_DIAG_CELL(chain_length, shift) ((chain_length) - 1u - (shift))

/* PROFILE_CTRL and PROFILE_STATUS */
#define LNL_PROFILE_COMMIT (1u << 0)
#define LNL_PROFILE_ACTIVATE (1u << 1)
#define LNL_PROFILE_SHADOW(v) ((v) & 0x3u)
#define LNL_SHADOW_EMPTY 0u
#define LNL_SHADOW_COMMITTING 1u
#define LNL_SHADOW_READY 2u
#define LNL_PROFILE_ACTIVE_BANK (1u << 4)
#define LNL_PROFILE_REFUSED (1u << 8)
#define LNL_PROFILE_REASON(v) (((v) >> 12) & 0xFu)

/* Commit refusal reasons, the first rule that fails in this order */
#define LNL_REASON_SYMBOLS 1u
#define LNL_REASON_KRAFT 2u
#define LNL_REASON_LOG2_LEN 3u
#define LNL_REASON_FAIL_INDEX 4u
#define LNL_REASON_CHAIN_COUNT 5u
#define LNL_REASON_CHAIN_LENGTH 6u
#define LNL_REASON_HOLD_BLOCK 7u

/* PROF_CELL: cell c is byte c & 3 of word LNL_REG_PROF_CELL(c >> 2). A hold
   entry ignores its tap and inverted bits */
#define LNL_CELL(tap, inverted) (((tap) & 0x3Fu) | (((inverted) & 1u) << 6))
#define LNL_CELL_HOLD (1u << 7)
#define LNL_CELL_SHIFT(c) (((c) & 3u) * 8u)

/* PROF_FAIL and PROF_GEOMETRY. OR LNL_PROF_HOLD_BLOCK into PROF_FAIL to make a
   block index stand for the held byte; it must differ from fail_block */
#define LNL_PROF_FAIL(fail_cluster, fail_block) \
  (((fail_cluster) & 0x1Fu) | (((fail_block) & 0x1Fu) << 8))
#define LNL_PROF_HOLD_BLOCK_ENABLE (1u << 24)
#define LNL_PROF_HOLD_BLOCK(index) ((((index) & 0x1Fu) << 16) | LNL_PROF_HOLD_BLOCK_ENABLE)
#define LNL_PROF_GEOMETRY(chain_count, chain_length) \
  (((chain_count) & 0x1FFu) | (((chain_length) & 0x7FFu) << 16))

/* TP_TABLE entry: group enables, one bit per test-point group, from LBIST
   pattern start on. Entry 0 starts at pattern 0 whatever its start field holds */
#define LNL_TP_GROUPS 16u
#define LNL_TP_ENTRIES 8u
#define LNL_TP_ENTRY(start, enables) ((((start) & 0xFFFFu) << 16) | ((enables) & 0xFFFFu))
#define LNL_TP_ENTRY_START(v) (((v) >> 16) & 0xFFFFu)
#define LNL_TP_ENTRY_ENABLES(v) ((v) & 0xFFFFu)
#define LNL_TP_GROUP(g) (1u << (g))

/* TP_CTRL: LBIST phase count P, 1 to 8, in bits 3:0. A field of 0 sets 1 and
   a field of 9 to 15 sets 8, and reads give the value in use */
#define LNL_TP_CTRL_PHASES(v) ((v) & 0xFu)
#define LNL_TP_PHASES_MIN 1u
#define LNL_TP_PHASES_MAX 8u
#define LNL_TP_CTRL_RESET 0x00000001u

/* TP_STATUS: the enables being driven, their entry, and whether a stream
   header named it (0 for the LBIST phase rule). All zero while no session
   drives tp_enable (after an end, stop or reset) */
#define LNL_TP_STATUS_ENABLES(v) ((v) & 0xFFFFu)
#define LNL_TP_STATUS_ENTRY(v) (((v) >> 16) & 0x7u)
#define LNL_TP_STATUS_STREAM (1u << 19)

/* STREAM_BURST: burst length 1 to LNL_STREAM_BURST_MAX beats (half the prefetch
   FIFO), outstanding bursts 1 to LNL_STREAM_OUTSTANDING_MAX */
#define LNL_STREAM_BURST(length, outstanding) \
  (((length) & 0x3Fu) | (((outstanding) & 0xFu) << 8))
#define LNL_STREAM_BURST_RESET 0x00000410u
#define LNL_STREAM_PREFETCH_WORDS 32u
#define LNL_STREAM_BURST_MAX 16u
#define LNL_STREAM_OUTSTANDING_MAX 8u

/* STREAM_TIMING: delivery period 1 to 255, start delay 1 to 65535 cycles */
#define LNL_STREAM_TIMING(period, start_delay) \
  (((period) & 0xFFu) | (((start_delay) & 0xFFFFu) << 16))
#define LNL_STREAM_TIMING_RESET 0x00400010u
#define LNL_STREAM_DRAIN_RESET 0x00000400u

/* STREAM_STATUS */
#define LNL_STREAM_DRAINING (1u << 0)
#define LNL_STREAM_DELIVERED(v) (((v) >> 8) & 0xFFFFFFu)

/* IRQ_ENABLE and IRQ_STATUS sources */
#define LNL_IRQ_DONE (1u << 0)
#define LNL_IRQ_FAIL (1u << 1)
#define LNL_IRQ_ERROR (1u << 2)
#define LNL_IRQ_LOG_NOT_EMPTY (1u << 3)
#define LNL_IRQ_LOG_OVERFLOW (1u << 4)
#define LNL_IRQ_ALL 0x1Fu

#endif
