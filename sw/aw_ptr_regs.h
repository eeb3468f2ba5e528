#ifndef AW_PTR_REGS_H
#define AW_PTR_REGS_H

/* Aweigh-PTR register map: byte offsets of 32-bit registers on the APB bus. */

/* identification */
#define AW_REG_ID 0x0000u
#define AW_REG_VERSION 0x0004u
#define AW_REG_STATUS 0x0008u
#define AW_REG_PARAMS 0x000Cu
#define AW_ID_VALUE 0x41575054u
#define AW_VERSION_VALUE 0x00010000u

/* STATUS fields */
#define AW_STATUS_INIT_DONE (1u << 0)
#define AW_STATUS_KILL_GLOBAL (1u << 1)
#define AW_STATUS_WATERMARK (1u << 2)
#define AW_STATUS_LINE_UP_SHIFT 4
#define AW_STATUS_LINE_UP_MASK (0x7u << AW_STATUS_LINE_UP_SHIFT)

/* PARAMS fields */
#define AW_PARAMS_INST_LOG2(v) ((v) & 0xFFu)
#define AW_PARAMS_CELLS_LOG2(v) (((v) >> 8) & 0xFFu)

/* interrupt */
#define AW_REG_IRQ_STATUS 0x0010u /* write 1 to clear */
#define AW_REG_IRQ_ENABLE 0x0014u
#define AW_IRQ_KILL (1u << 0)
#define AW_IRQ_RESYNC (1u << 1)
#define AW_IRQ_LINE_DOWN (1u << 2)

/* timers and buffer */
#define AW_REG_LINE_TIMEOUT 0x0020u
#define AW_REG_GAP_TIMER 0x0024u
#define AW_REG_RETRY_TIMER 0x0028u
#define AW_REG_BUF_USED 0x002Cu

/* kill and rearm */
#define AW_REG_KILL_CMD 0x0040u
#define AW_REG_REARM 0x0044u
#define AW_REG_PIN0_MAP 0x0048u
#define AW_REG_PIN1_MAP 0x004Cu
#define AW_REG_KILL_GLOBAL 0x0050u
#define AW_REG_KILL_CLIENT_LO 0x0054u
#define AW_REG_KILL_CLIENT_HI 0x0058u
#define AW_REG_KILL_CHAN 0x005Cu
#define AW_REG_KILL_INST_SEL 0x0060u
#define AW_REG_KILL_INST 0x0064u
#define AW_REG_REARM_STATUS 0x0068u

/* KILL_CMD, REARM and PINn_MAP fields */
#define AW_KILL_WORD(scope, target) ((((scope) & 0x3u) << 16) | ((target) & 0xFFFFu))
#define AW_SCOPE_GLOBAL 0u
#define AW_SCOPE_CLIENT 1u
#define AW_SCOPE_CHANNEL 2u
#define AW_SCOPE_INST 3u
#define AW_REARM_STATUS_REFUSED (1u << 0)
#define AW_REARM_STATUS_OK (1u << 1)

/* indirect instrument table access */
#define AW_REG_INST_ADDR 0x0080u
#define AW_REG_INST_DATA(n) (0x0084u + 4u * (n)) /* n = 0..4, entry bits 32n+31..32n */
#define AW_REG_INST_CFG 0x0098u
#define AW_REG_INST_CMD 0x009Cu
#define AW_INST_CFG(chan, cls) ((((cls) & 0x7u) << 8) | ((chan) & 0x1Fu))
#define AW_INST_CMD_READ 1u
#define AW_INST_CMD_CONFIGURE 2u
#define AW_INST_CMD_REMOVE 3u

/* counters */
#define AW_REG_COUNTER(k) (0x0100u + 4u * (k)) /* k = 0..63 */
#define AW_REG_COUNTER_CLEAR 0x0200u

/* class parameters, k = 0..7 */
#define AW_REG_CLASS_BAND(k) (0x0400u + 16u * (k))
#define AW_REG_CLASS_MAX_QTY(k) (0x0404u + 16u * (k))
#define AW_REG_CLASS_THRESH(k) (0x0408u + 16u * (k))

/* session map, s = 0..63 */
#define AW_REG_SESS_MAP(s) (0x0800u + 4u * (s))
#define AW_SESS_MAP(client, enable) ((((enable) & 0x1u) << 31) | ((client) & 0x3Fu))

/* line channel maps, line r = 0..2 (A, B, recovery), channel c = 0..31 */
#define AW_REG_MAP_GROUP(r, c) (0x1000u + 0x100u * (r) + 8u * (c))
#define AW_REG_MAP_PORT(r, c) (0x1004u + 0x100u * (r) + 8u * (c))
#define AW_MAP_PORT(port, enable) ((((enable) & 0x1u) << 31) | ((port) & 0xFFFFu))

/* counter index table */
#define AW_CNT_RX_FRAMES_A 0
#define AW_CNT_RX_FRAMES_B 1
#define AW_CNT_RX_FRAMES_R 2
#define AW_CNT_RX_DROP(cause) (2 + (cause)) /* receiver drop cause 1..11, all lines */
#define AW_CNT_TBL_APPLIED 14
#define AW_CNT_TBL_UNKNOWN 15
#define AW_CNT_TBL_HEARTBEAT 16
#define AW_CNT_TBL_PACKETS 17
#define AW_CNT_ORD_ACCEPTED 18
#define AW_CNT_ORD_REJECTED 19
#define AW_CNT_RSN(reason) (19 + (reason)) /* reject reason 1..12 */
#define AW_CNT_VERDICT(line, verdict) (32 + 8 * (line) + (verdict))
#define AW_CNT_KILLS 56
#define AW_CNT_REARM_OK 57
#define AW_CNT_REARM_REFUSED 58
#define AW_CNT_RESYNCS 59
#define AW_CNT_LINE_DOWN 60
#define AW_CNT_EXE_REFUSED 61  /* not counted yet, reads 0 */
#define AW_CNT_RTX_REQUESTS 62 /* not counted yet, reads 0 */
#define AW_CNT_EVENT_LOST 63   /* not counted yet, reads 0 */

#endif
