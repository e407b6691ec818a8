/* Maulstick-TOE host register map */
#ifndef MTOE_REGS_H
#define MTOE_REGS_H

/* Global registers */
#define MTOE_REG_ID            0x000u
#define MTOE_REG_CAPS          0x004u
#define MTOE_REG_MAC_LO        0x010u
#define MTOE_REG_MAC_HI        0x014u
#define MTOE_REG_VLAN          0x018u
#define MTOE_REG_TICK          0x020u
#define MTOE_REG_TS_DIV        0x024u
#define MTOE_REG_RTO_MIN       0x028u
#define MTOE_REG_RTO_MAX       0x02Cu
#define MTOE_REG_RTO_INIT      0x030u
#define MTOE_REG_DELACK        0x034u
#define MTOE_REG_KEEPALIVE     0x038u
#define MTOE_REG_TIME_WAIT     0x03Cu
#define MTOE_REG_RETRY         0x040u
#define MTOE_REG_CHACK         0x044u
#define MTOE_REG_FREE_PAGES    0x048u
#define MTOE_REG_EXC_DROPPED   0x04Cu

/* Session window */
#define MTOE_REG_SESSION       0x100u
#define MTOE_REG_PEER_MAC_LO   0x104u
#define MTOE_REG_PEER_MAC_HI   0x108u
#define MTOE_REG_VLAN_TAG      0x10Cu
#define MTOE_REG_LOCAL_IP      0x110u
#define MTOE_REG_PEER_IP       0x114u
#define MTOE_REG_PORTS         0x118u
#define MTOE_REG_IP_PARAMS     0x11Cu
#define MTOE_REG_TCP_PARAMS    0x120u
#define MTOE_REG_RCV_WND       0x124u
#define MTOE_REG_MSG_LEN01     0x128u
#define MTOE_REG_MSG_LEN23     0x12Cu
#define MTOE_REG_ISN           0x130u
#define MTOE_REG_COMMAND       0x134u
#define MTOE_REG_CMD_STATUS    0x138u
#define MTOE_REG_RB_STATE      0x140u
#define MTOE_REG_RB_SND_UNA    0x144u
#define MTOE_REG_RB_SND_NXT    0x148u
#define MTOE_REG_RB_RCV_NXT    0x14Cu
#define MTOE_REG_RB_SND_WND    0x150u
#define MTOE_REG_RB_TS_RECENT  0x154u
#define MTOE_REG_RB_PEER       0x158u
#define MTOE_REG_RB_PAGES      0x15Cu

/* Counters */
#define MTOE_REG_DROP(reason)  (0x400u + 4u * (unsigned)(reason))
#define MTOE_REG_RX_FRAMES_LO  0x480u
#define MTOE_REG_RX_FRAMES_HI  0x484u
#define MTOE_REG_TX_FRAMES_LO  0x488u
#define MTOE_REG_TX_FRAMES_HI  0x48Cu
#define MTOE_REG_RX_DELIVERED  0x490u
#define MTOE_REG_TX_KIND(kind) (0x4C0u + 4u * (unsigned)(kind))
#define MTOE_REG_RESULT(code)  (0x500u + 4u * (unsigned)(code))

#define MTOE_ID_VALUE          0x4D544F45u

/* Reset values */
#define MTOE_TICK_RESET        333u
#define MTOE_TS_DIV_RESET      1000u
#define MTOE_RTO_MIN_RESET     200000u
#define MTOE_RTO_MAX_RESET     60000000u
#define MTOE_RTO_INIT_RESET    1000000u
#define MTOE_DELACK_RESET      40000u
#define MTOE_KEEPALIVE_RESET   7200000u
#define MTOE_TIME_WAIT_RESET   60000u
#define MTOE_RETRY_RESET       8u
#define MTOE_CHACK_RESET       1000u

/* Fields */
#define MTOE_CAPS_SESSIONS(v)      ((v) & 0xFFFFu)
#define MTOE_CAPS_PAGES(v)         (((v) >> 16) & 0xFFFFu)
#define MTOE_MAC_HI_MASK           0x0000FFFFu
#define MTOE_TICK_MASK             0x0000FFFFu
#define MTOE_TS_DIV_MASK           0x0000FFFFu
#define MTOE_RETRY_MASK            0x000000FFu
#define MTOE_CHACK_MASK            0x0000FFFFu
#define MTOE_SESSION_MASK          0x0000001Fu
#define MTOE_PEER_MAC_HI_MASK      0x0000FFFFu
#define MTOE_COMMAND_OPCODE_MASK   0x0000000Fu
#define MTOE_VLAN_VID_MASK         0x00000FFFu
#define MTOE_VLAN_EXPECT           (1u << 16)
#define MTOE_VLAN_TAG_TCI_MASK     0x0000FFFFu
#define MTOE_VLAN_TAG_PRESENT      (1u << 16)
#define MTOE_PORTS(local, peer)    ((((unsigned)(local) & 0xFFFFu) << 16) | ((unsigned)(peer) & 0xFFFFu))
#define MTOE_IP_PARAMS(ttl, dscp)  (((unsigned)(ttl) & 0xFFu) | (((unsigned)(dscp) & 0x3Fu) << 8))
#define MTOE_TCP_MSS_MASK          0x0000FFFFu
#define MTOE_TCP_WSCALE_SHIFT      16
#define MTOE_TCP_WSCALE_MASK       (0xFu << 16)
#define MTOE_TCP_REQ_WSCALE        (1u << 20)
#define MTOE_TCP_REQ_TS            (1u << 21)
#define MTOE_MSG_LEN(lo, hi)       (((unsigned)(lo) & 0x7FFu) | (((unsigned)(hi) & 0x7FFu) << 16))

#define MTOE_CMD_STATUS_BUSY       (1u << 0)
#define MTOE_CMD_STATUS_DONE       (1u << 1)
#define MTOE_CMD_STATUS_REFUSE(v)  (((v) >> 4) & 0xFu)
#define MTOE_CMD_STATUS_OPCODE(v)  (((v) >> 8) & 0xFu)

#define MTOE_RB_STATE_MASK         0x0000000Fu
#define MTOE_RB_PAGES_MASK         0x0000007Fu
#define MTOE_RB_PEER_MSS(v)        ((v) & 0xFFFFu)
#define MTOE_RB_PEER_WSCALE(v)     (((v) >> 16) & 0xFu)
#define MTOE_RB_PEER_WS_OK         (1u << 20)
#define MTOE_RB_PEER_TS_OK         (1u << 21)

/* Command opcodes */
#define MTOE_CMD_NONE        0u
#define MTOE_CMD_INSERT      1u
#define MTOE_CMD_DELETE      2u
#define MTOE_CMD_OPEN        3u
#define MTOE_CMD_CLOSE       4u
#define MTOE_CMD_ABORT       5u
#define MTOE_CMD_READBACK    6u
#define MTOE_CMD_WINDOW      7u
#define MTOE_CMD_BUILD       8u

/* Command refusals */
#define MTOE_REFUSE_NONE       0u
#define MTOE_REFUSE_STATE      1u
#define MTOE_REFUSE_DUPLICATE  2u
#define MTOE_REFUSE_NO_KEY     3u
#define MTOE_REFUSE_OPCODE     4u
#define MTOE_REFUSE_SESSION    5u
#define MTOE_REFUSE_BUSY       6u

/* TCP states */
#define MTOE_ST_CLOSED         0u
#define MTOE_ST_SYN_SENT       1u
#define MTOE_ST_SYN_RECEIVED   2u
#define MTOE_ST_ESTABLISHED    3u
#define MTOE_ST_FIN_WAIT_1     4u
#define MTOE_ST_FIN_WAIT_2     5u
#define MTOE_ST_CLOSE_WAIT     6u
#define MTOE_ST_CLOSING        7u
#define MTOE_ST_LAST_ACK       8u
#define MTOE_ST_TIME_WAIT      9u

/* Drop reasons */
#define MTOE_DROP_MAC_ERROR      1u
#define MTOE_DROP_RUNT           2u
#define MTOE_DROP_TRUNCATED      3u
#define MTOE_DROP_DST_MAC        4u
#define MTOE_DROP_ETHERTYPE      5u
#define MTOE_DROP_VLAN           6u
#define MTOE_DROP_IP_HEADER      7u
#define MTOE_DROP_IP_OPTIONS     8u
#define MTOE_DROP_FRAGMENT       9u
#define MTOE_DROP_IP_CHECKSUM    10u
#define MTOE_DROP_NOT_TCP        11u
#define MTOE_DROP_TCP_HEADER     12u
#define MTOE_DROP_TCP_OPTION     13u
#define MTOE_DROP_TCP_CHECKSUM   14u
#define MTOE_DROP_NO_SESSION     15u
#define MTOE_DROP_PAWS           16u
#define MTOE_DROP_SEQ_WINDOW     17u
#define MTOE_DROP_OUT_OF_ORDER   18u
#define MTOE_DROP_RST_CHALLENGE  19u
#define MTOE_DROP_RST_INVALID    20u
#define MTOE_DROP_SYN_CHALLENGE  21u
#define MTOE_DROP_ACK_INVALID    22u
#define MTOE_DROP_STATE          23u
#define MTOE_DROP_REASONS        24u

/* Transmit frame kinds */
#define MTOE_STX_ORDER      0u
#define MTOE_STX_RTX_FAST   1u
#define MTOE_STX_RTX_RTO    2u
#define MTOE_STX_ACK        3u
#define MTOE_STX_DUPACK     4u
#define MTOE_STX_CHALLENGE  5u
#define MTOE_STX_RST        6u
#define MTOE_STX_SYN        7u
#define MTOE_STX_FIN        8u
#define MTOE_STX_PROBE      9u
#define MTOE_STX_CUT        10u
#define MTOE_STX_POISON     11u
#define MTOE_STX_KINDS      12u

/* Order results */
#define MTOE_RES_SENT      0u
#define MTOE_RES_ABORTED   1u
#define MTOE_RES_DEADLINE  2u
#define MTOE_RES_WINDOW    3u
#define MTOE_RES_STATE     4u
#define MTOE_RES_REFUSED   5u
#define MTOE_RES_LENGTH    6u

/* Strategy port order_ready, one bit per session and message type */
#define MTOE_MSG_TYPES              4u
#define MTOE_ORDER_READY_BIT(s, t)  ((unsigned)(s) * MTOE_MSG_TYPES + ((unsigned)(t) & 3u))

/* Exception records */
#define MTOE_EXC_CODE(r)     ((unsigned)(((r) >> 56) & 0xFFu))
#define MTOE_EXC_SESSION(r)  ((unsigned)(((r) >> 48) & 0xFFu))
#define MTOE_EXC_AUX(r)      ((unsigned)(((r) >> 32) & 0xFFFFu))
#define MTOE_EXC_DATA(r)     ((unsigned)((r) & 0xFFFFFFFFu))

#define MTOE_EXC_STATE_CHANGE  1u
#define MTOE_EXC_PEER_RST      2u
#define MTOE_EXC_RETRY_LIMIT   3u
#define MTOE_EXC_DEADLINE      4u
#define MTOE_EXC_LATE_STROBE   5u
#define MTOE_EXC_CMD_REFUSED   6u
#define MTOE_EXC_TEMPLATE      7u
#define MTOE_EXC_ORDER_LENGTH  8u

#define MTOE_EXC_REFUSED_OPCODE(aux)  (((aux) >> 4) & 0xFu)
#define MTOE_EXC_REFUSED_CODE(aux)    ((aux) & 0xFu)

#define MTOE_LATE_COMMIT  0u
#define MTOE_LATE_ABORT   1u
#define MTOE_LATE_FIELD   2u

#endif
