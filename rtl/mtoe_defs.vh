// Maulstick-TOE shared widths, codes, states and register offsets
`ifndef MTOE_DEFS_VH
`define MTOE_DEFS_VH

// Datapath
`define MTOE_DATA_W 64
`define MTOE_KEEP_W 8
`define MTOE_SEQ_W 32
`define MTOE_CSUM_W 16
`define MTOE_MAC_W 48
`define MTOE_IP_W 32
`define MTOE_PORT_W 16
`define MTOE_WND_W 16
`define MTOE_IPID_W 16
`define MTOE_MSS_W 16
`define MTOE_WSCALE_W 4
`define MTOE_TS_W 32
`define MTOE_TIME_W 32
`define MTOE_VID_W 12
`define MTOE_TCI_W 16

// Reference configuration (the product ships at these values)
`define MTOE_SESSIONS 32
`define MTOE_PAGES 1024
`define MTOE_PAGE_BYTES 256
`define MTOE_SESSION_PAGE_CAP 64
`define MTOE_PAGE_CNT_W 7

// Order channel
`define MTOE_TYPES 4
`define MTOE_TYPE_W 2
`define MTOE_LEN_W 11
`define MTOE_MAX_ORDER_BYTES 1024
`define MTOE_BEAT_W 7
`define MTOE_FLOP_BEATS 16
`define MTOE_FIT_BEATS 11
`define MTOE_SEG_PAGES_MAX 4
`define MTOE_CSUM_BEAT 6

// Template slots
`define MTOE_SLOT_W 3
`define MTOE_SLOTS 6
`define MTOE_SLOT_SYN 3'd0
`define MTOE_SLOT_CTRL 3'd1
`define MTOE_SLOT_ORDER0 3'd2
`define MTOE_SLOT_WORDS 10
`define MTOE_SLOT_WORD_W 4

// Header lengths on transmit
`define MTOE_HDR_BASE 54
`define MTOE_HDR_VLAN 58
`define MTOE_HDR_TS 66
`define MTOE_HDR_VLAN_TS 70

// TCP flag bit positions
`define MTOE_FLAGS_W 8
`define MTOE_FLAG_FIN 0
`define MTOE_FLAG_SYN 1
`define MTOE_FLAG_RST 2
`define MTOE_FLAG_PSH 3
`define MTOE_FLAG_ACK 4
`define MTOE_FLAG_URG 5

// TCP states
`define MTOE_STATE_W 4
`define MTOE_ST_CLOSED 4'd0
`define MTOE_ST_SYN_SENT 4'd1
`define MTOE_ST_SYN_RECEIVED 4'd2
`define MTOE_ST_ESTABLISHED 4'd3
`define MTOE_ST_FIN_WAIT_1 4'd4
`define MTOE_ST_FIN_WAIT_2 4'd5
`define MTOE_ST_CLOSE_WAIT 4'd6
`define MTOE_ST_CLOSING 4'd7
`define MTOE_ST_LAST_ACK 4'd8
`define MTOE_ST_TIME_WAIT 4'd9

// Drop reasons, parser then session engine
`define MTOE_REASON_W 5
`define MTOE_REASONS 24
`define MTOE_DROP_NONE 5'd0
`define MTOE_DROP_MAC_ERROR 5'd1
`define MTOE_DROP_RUNT 5'd2
`define MTOE_DROP_TRUNCATED 5'd3
`define MTOE_DROP_DST_MAC 5'd4
`define MTOE_DROP_ETHERTYPE 5'd5
`define MTOE_DROP_VLAN 5'd6
`define MTOE_DROP_IP_HEADER 5'd7
`define MTOE_DROP_IP_OPTIONS 5'd8
`define MTOE_DROP_FRAGMENT 5'd9
`define MTOE_DROP_IP_CHECKSUM 5'd10
`define MTOE_DROP_NOT_TCP 5'd11
`define MTOE_DROP_TCP_HEADER 5'd12
`define MTOE_DROP_TCP_OPTION 5'd13
`define MTOE_DROP_TCP_CHECKSUM 5'd14
`define MTOE_DROP_NO_SESSION 5'd15
`define MTOE_DROP_PAWS 5'd16
`define MTOE_DROP_SEQ_WINDOW 5'd17
`define MTOE_DROP_OUT_OF_ORDER 5'd18
`define MTOE_DROP_RST_CHALLENGE 5'd19
`define MTOE_DROP_RST_INVALID 5'd20
`define MTOE_DROP_SYN_CHALLENGE 5'd21
`define MTOE_DROP_ACK_INVALID 5'd22
`define MTOE_DROP_STATE 5'd23

// Order results
`define MTOE_RESULT_W 3
`define MTOE_RES_SENT 3'd0
`define MTOE_RES_ABORTED 3'd1
`define MTOE_RES_DEADLINE 3'd2
`define MTOE_RES_WINDOW 3'd3
`define MTOE_RES_STATE 3'd4
`define MTOE_RES_REFUSED 3'd5
`define MTOE_RES_LENGTH 3'd6

// Control-segment requests from the session engine to the arbiter
`define MTOE_CTL_W 4
`define MTOE_CTL_NONE 4'd0
`define MTOE_CTL_ACK 4'd1
`define MTOE_CTL_DUPACK 4'd2
`define MTOE_CTL_CHALLENGE 4'd3
`define MTOE_CTL_RST 4'd4
`define MTOE_CTL_SYN 4'd5
`define MTOE_CTL_FIN 4'd6
`define MTOE_CTL_PROBE 4'd7
`define MTOE_CTL_KEEPALIVE 4'd8
`define MTOE_CTL_SYNACK 4'd9

// Retransmission request kinds
`define MTOE_RTX_W 2
`define MTOE_RTX_FAST 2'd0
`define MTOE_RTX_RTO 2'd1
`define MTOE_RTX_PREFETCH 2'd2

// Timer commands from the session engine
`define MTOE_TCMD_W 4
`define MTOE_TCMD_INIT 4'd0
`define MTOE_TCMD_RTO_START 4'd1
`define MTOE_TCMD_RTO_STOP 4'd2
`define MTOE_TCMD_RTO_RESTART 4'd3
`define MTOE_TCMD_RTO_BACKOFF 4'd4
`define MTOE_TCMD_RTT_ACK 4'd5
`define MTOE_TCMD_DELACK_ARM 4'd6
`define MTOE_TCMD_DELACK_STOP 4'd7
`define MTOE_TCMD_KEEPALIVE 4'd8
`define MTOE_TCMD_TIME_WAIT 4'd9
`define MTOE_TCMD_LONG_STOP 4'd10
`define MTOE_TCMD_CLEAR 4'd11
`define MTOE_TCMD_KEEPALIVE_AGAIN 4'd12

// Timer expiry events to the session engine
`define MTOE_TEV_W 2
`define MTOE_TEV_RTO 2'd0
`define MTOE_TEV_DELACK 2'd1
`define MTOE_TEV_KEEPALIVE 2'd2
`define MTOE_TEV_TIME_WAIT 2'd3

// Host events to the session engine
`define MTOE_HEV_W 3
`define MTOE_HEV_OPEN 3'd1
`define MTOE_HEV_CLOSE 3'd2
`define MTOE_HEV_ABORT 3'd3
`define MTOE_HEV_READBACK 3'd4
`define MTOE_HEV_WINDOW 3'd5

// Host command opcodes (COMMAND register)
`define MTOE_CMD_W 4
`define MTOE_CMD_NONE 4'd0
`define MTOE_CMD_INSERT 4'd1
`define MTOE_CMD_DELETE 4'd2
`define MTOE_CMD_OPEN 4'd3
`define MTOE_CMD_CLOSE 4'd4
`define MTOE_CMD_ABORT 4'd5
`define MTOE_CMD_READBACK 4'd6
`define MTOE_CMD_WINDOW 4'd7
`define MTOE_CMD_BUILD 4'd8

// Command refusal reasons
`define MTOE_REFUSE_W 4
`define MTOE_REFUSE_NONE 4'd0
`define MTOE_REFUSE_STATE 4'd1
`define MTOE_REFUSE_DUPLICATE 4'd2
`define MTOE_REFUSE_NO_KEY 4'd3
`define MTOE_REFUSE_OPCODE 4'd4
`define MTOE_REFUSE_SESSION 4'd5
`define MTOE_REFUSE_BUSY 4'd6

// Exception records: code, session, aux, data
`define MTOE_EXC_W 64
`define MTOE_EXC_CODE_W 8
`define MTOE_EXC_AUX_W 16
`define MTOE_EXC_DATA_W 32
`define MTOE_EXC_CODE_LSB 56
`define MTOE_EXC_SESSION_LSB 48
`define MTOE_EXC_AUX_LSB 32
`define MTOE_EXC_STATE_CHANGE 8'd1
`define MTOE_EXC_PEER_RST 8'd2
`define MTOE_EXC_RETRY_LIMIT 8'd3
`define MTOE_EXC_DEADLINE 8'd4
`define MTOE_EXC_LATE_STROBE 8'd5
`define MTOE_EXC_CMD_REFUSED 8'd6
`define MTOE_EXC_TEMPLATE 8'd7
`define MTOE_EXC_ORDER_LENGTH 8'd8

// Late strobe kinds (exception aux)
`define MTOE_LATE_COMMIT 16'd0
`define MTOE_LATE_ABORT 16'd1
`define MTOE_LATE_FIELD 16'd2

// Transmit frame kinds (statistics)
`define MTOE_STX_W 4
`define MTOE_STX_ORDER 4'd0
`define MTOE_STX_RTX_FAST 4'd1
`define MTOE_STX_RTX_RTO 4'd2
`define MTOE_STX_ACK 4'd3
`define MTOE_STX_DUPACK 4'd4
`define MTOE_STX_CHALLENGE 4'd5
`define MTOE_STX_RST 4'd6
`define MTOE_STX_SYN 4'd7
`define MTOE_STX_FIN 4'd8
`define MTOE_STX_PROBE 4'd9
`define MTOE_STX_CUT 4'd10
`define MTOE_STX_POISON 4'd11
`define MTOE_STX_KINDS 12

// Arbiter fairness bound after an order's tlast (cycles)
`define MTOE_STARVE_LIMIT 256

// Register map (byte offsets, 32-bit registers)
`define MTOE_AXIL_ADDR_W 12
`define MTOE_AXIL_DATA_W 32
`define MTOE_REG_ID 12'h000
`define MTOE_REG_CAPS 12'h004
`define MTOE_REG_MAC_LO 12'h010
`define MTOE_REG_MAC_HI 12'h014
`define MTOE_REG_VLAN 12'h018
`define MTOE_REG_TICK 12'h020
`define MTOE_REG_TS_DIV 12'h024
`define MTOE_REG_RTO_MIN 12'h028
`define MTOE_REG_RTO_MAX 12'h02C
`define MTOE_REG_RTO_INIT 12'h030
`define MTOE_REG_DELACK 12'h034
`define MTOE_REG_KEEPALIVE 12'h038
`define MTOE_REG_TIME_WAIT 12'h03C
`define MTOE_REG_RETRY 12'h040
`define MTOE_REG_CHACK 12'h044
`define MTOE_REG_FREE_PAGES 12'h048
`define MTOE_REG_EXC_DROPPED 12'h04C
`define MTOE_REG_SESSION 12'h100
`define MTOE_REG_PEER_MAC_LO 12'h104
`define MTOE_REG_PEER_MAC_HI 12'h108
`define MTOE_REG_VLAN_TAG 12'h10C
`define MTOE_REG_LOCAL_IP 12'h110
`define MTOE_REG_PEER_IP 12'h114
`define MTOE_REG_PORTS 12'h118
`define MTOE_REG_IP_PARAMS 12'h11C
`define MTOE_REG_TCP_PARAMS 12'h120
`define MTOE_REG_RCV_WND 12'h124
`define MTOE_REG_MSG_LEN01 12'h128
`define MTOE_REG_MSG_LEN23 12'h12C
`define MTOE_REG_ISN 12'h130
`define MTOE_REG_COMMAND 12'h134
`define MTOE_REG_CMD_STATUS 12'h138
`define MTOE_REG_RB_STATE 12'h140
`define MTOE_REG_RB_SND_UNA 12'h144
`define MTOE_REG_RB_SND_NXT 12'h148
`define MTOE_REG_RB_RCV_NXT 12'h14C
`define MTOE_REG_RB_SND_WND 12'h150
`define MTOE_REG_RB_TS_RECENT 12'h154
`define MTOE_REG_RB_PEER 12'h158
`define MTOE_REG_RB_PAGES 12'h15C
`define MTOE_REG_DROP_BASE 12'h400
`define MTOE_REG_RX_FRAMES_LO 12'h480
`define MTOE_REG_RX_FRAMES_HI 12'h484
`define MTOE_REG_TX_FRAMES_LO 12'h488
`define MTOE_REG_TX_FRAMES_HI 12'h48C
`define MTOE_REG_RX_DELIVERED 12'h490
`define MTOE_REG_TX_KIND_BASE 12'h4C0
`define MTOE_REG_RESULT_BASE 12'h500

// Session parameter write bus: register index of the session window
`define MTOE_PRM_ADDR_W 6

`define MTOE_ID_VALUE 32'h4D544F45

// Memory macro selection for the RAM wrappers
`define MTOE_MACRO_NONE 0
`define MTOE_MACRO_RAM_256X256 1
`define MTOE_MACRO_RAM_2048X39 2
`define MTOE_MACRO_RAM_64X256 3
`define MTOE_MACRO_RF_128X64 4
`define MTOE_MACRO_RF_32X46 5

`endif
