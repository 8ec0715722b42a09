// Innisfail-PTR shared definitions

`ifndef PTR_DEFS_VH
`define PTR_DEFS_VH

// Stream and bus widths
`define PTR_DATA_W 64
`define PTR_KEEP_W 8
`define PTR_BEATS 8
`define PTR_BEAT_W 3
`define PTR_MSG_BYTES 64
`define PTR_APB_ADDR_W 16
`define PTR_APB_DATA_W 32
`define PTR_RAW_SESSION_W 16
`define PTR_ACCOUNT_W 16
`define PTR_PRICE_W 32
`define PTR_QTY_W 32
`define PTR_CLORD_W 32
`define PTR_SEQ_W 32
`define PTR_NOTIONAL_W 64
`define PTR_BIG_W 64
`define PTR_TIME_W 64
`define PTR_BUF_W 3
`define PTR_BUF_SLOTS 8

// ECC word
`define PTR_WORD_W 32
`define PTR_CODE_W 39

// Message version
`define PTR_VERSION 8'h01

// Message types, byte 2
`define PTR_TYPE_W 8
`define PTR_MSG_NEW 8'h01
`define PTR_MSG_CANCEL 8'h02
`define PTR_MSG_REPLACE 8'h03
`define PTR_MSG_ACK 8'h11
`define PTR_MSG_FILL 8'h12
`define PTR_MSG_CANCEL_ACK 8'h13
`define PTR_MSG_EXCH_REJECT 8'h14
`define PTR_MSG_REJECT 8'h21
`define PTR_MSG_CANCEL_NOTICE 8'h22

// Flags, byte 6
`define PTR_FLAG_GENERATED 0

// Sides, byte 20
`define PTR_SIDE_BUY 8'h00
`define PTR_SIDE_SELL 8'h01

// Request kinds answered by an ack, cancel-ack or exchange reject, byte 21
`define PTR_REQ_NONE 8'h00
`define PTR_REQ_NEW 8'h01
`define PTR_REQ_CANCEL 8'h02
`define PTR_REQ_REPLACE 8'h03

// Byte offsets of message fields
`define PTR_OFF_LENGTH 0
`define PTR_OFF_TYPE 2
`define PTR_OFF_VERSION 3
`define PTR_OFF_SESSION 4
`define PTR_OFF_FLAGS 6
`define PTR_OFF_SEQ 8
`define PTR_OFF_CLORD 12
`define PTR_OFF_INSTRUMENT 16
`define PTR_OFF_SIDE 20
`define PTR_OFF_KIND 21
`define PTR_OFF_AUX 22
`define PTR_OFF_PRICE 24
`define PTR_OFF_QTY 28
`define PTR_OFF_ECHO_SEQ 24

// Bit ranges of fields within their beat
`define PTR_F_LENGTH 15:0
`define PTR_F_TYPE 23:16
`define PTR_F_VERSION 31:24
`define PTR_F_SESSION 47:32
`define PTR_F_FLAGS 55:48
`define PTR_F_SEQ 31:0
`define PTR_F_CLORD 63:32
`define PTR_F_INSTRUMENT 31:0
`define PTR_F_SIDE 39:32
`define PTR_F_KIND 47:40
`define PTR_F_AUX 63:48
`define PTR_F_PRICE 31:0
`define PTR_F_QTY 63:32

// Reject reason codes; a lower code wins
`define PTR_REASON_W 8
`define PTR_RSN_NONE 8'h00
`define PTR_RSN_BAD_LENGTH 8'h01
`define PTR_RSN_BAD_TYPE 8'h02
`define PTR_RSN_BAD_VERSION 8'h03
`define PTR_RSN_BAD_FRAMING 8'h04
`define PTR_RSN_BAD_FIELD 8'h05
`define PTR_RSN_BAD_SESSION 8'h06
`define PTR_RSN_BAD_SEQUENCE 8'h07
`define PTR_RSN_TABLE_ERROR 8'h08
`define PTR_RSN_GLOBAL_KILL 8'h09
`define PTR_RSN_ACCOUNT_KILL 8'h0A
`define PTR_RSN_SESSION_KILL 8'h0B
`define PTR_RSN_REJECT_NEW 8'h0C
`define PTR_RSN_THROTTLE 8'h0D
`define PTR_RSN_BAD_INSTRUMENT 8'h0E
`define PTR_RSN_RESTRICTED 8'h0F
`define PTR_RSN_PRICE_COLLAR 8'h10
`define PTR_RSN_MAX_QUANTITY 8'h11
`define PTR_RSN_MAX_NOTIONAL 8'h12
`define PTR_RSN_DUPLICATE_ID 8'h13
`define PTR_RSN_UNKNOWN_ORDER 8'h14
`define PTR_RSN_REQUEST_PENDING 8'h15
`define PTR_RSN_REPLACE_MISMATCH 8'h16
`define PTR_RSN_REPLACE_TOO_SMALL 8'h17
`define PTR_RSN_CREDIT 8'h18
`define PTR_RSN_POSITION 8'h19
`define PTR_RSN_TABLE_FULL 8'h1A

// Cancel notice causes, byte 21 of a cancel notice
`define PTR_MC_SCOPE_W 2
`define PTR_MC_SESSION 2'd1
`define PTR_MC_ACCOUNT 2'd2
`define PTR_MC_GLOBAL 2'd3
`define PTR_MC_KINDS_W 3
`define PTR_MC_KIND_SESSION 0
`define PTR_MC_KIND_ACCOUNT 1
`define PTR_MC_KIND_GLOBAL 2

// Order-op kinds from ptr_chk to the order, exposure and position tables
`define PTR_OPK_W 2
`define PTR_OPK_NONE 2'd0
`define PTR_OPK_NEW 2'd1
`define PTR_OPK_CANCEL 2'd2
`define PTR_OPK_REPLACE 2'd3

// Order-table check results at X1
`define PTR_OST_W 3
`define PTR_OST_OK 3'd0
`define PTR_OST_DUPLICATE 3'd1
`define PTR_OST_UNKNOWN 3'd2
`define PTR_OST_PENDING 3'd3
`define PTR_OST_MISMATCH 3'd4
`define PTR_OST_TOO_SMALL 3'd5
`define PTR_OST_FULL 3'd6

// Feedback match kinds from ptr_fb to ptr_ord
`define PTR_MK_W 3
`define PTR_MK_ACK_NEW 3'd0
`define PTR_MK_ACK_REPLACE 3'd1
`define PTR_MK_FILL 3'd2
`define PTR_MK_CANCEL_ACK 3'd3
`define PTR_MK_REJ_NEW 3'd4
`define PTR_MK_REJ_CANCEL 3'd5
`define PTR_MK_REJ_REPLACE 3'd6
`define PTR_MK_CANCEL_UNSOL 3'd7

// Pending client request of an open order
`define PTR_PEND_W 2
`define PTR_PEND_NONE 2'd0
`define PTR_PEND_NEW 2'd1
`define PTR_PEND_CANCEL 2'd2
`define PTR_PEND_REPLACE 2'd3

// Outcome kinds from ptr_chk to ptr_egress
`define PTR_OUT_W 2
`define PTR_OUT_VOID 2'd0
`define PTR_OUT_FORWARD 2'd1
`define PTR_OUT_REJECT 2'd2
`define PTR_OUT_GEN_CANCEL 2'd3

// Table identifiers of the host window
`define PTR_TBL_W 4
`define PTR_TBL_SESSION 4'd0
`define PTR_TBL_INSTRUMENT 4'd1
`define PTR_TBL_ACCOUNT 4'd2
`define PTR_TBL_EXPOSURE 4'd3
`define PTR_TBL_POSITION 4'd4
`define PTR_TBL_ORDER 4'd5
`define PTR_TBL_IN_SEQ 4'd6
`define PTR_TBL_FB_SEQ 4'd7
`define PTR_TBL_THROTTLE 4'd8
`define PTR_TBL_EXCH_SEQ 4'd9
`define PTR_TBL_CLIENT_SEQ 4'd10
`define PTR_TBL_ORDER_KEY 4'd11
`define PTR_TBL_FREE_LIST 4'd12
`define PTR_TBL_AGE 4'd13
`define PTR_TBL_NONE 4'd15

// Host table operations
`define PTR_HOP_W 4
`define PTR_HOP_NONE 4'd0
`define PTR_HOP_READ 4'd1
`define PTR_HOP_WRITE 4'd2
`define PTR_HOP_SWAP 4'd3
`define PTR_HOP_SNAPSHOT 4'd4
`define PTR_HOP_RESTORE 4'd5
`define PTR_HOP_INVALIDATE 4'd6
`define PTR_HOP_CLEAR_WAY 4'd7

// Host op completion status
`define PTR_HST_W 4
`define PTR_HST_OK 4'd0
`define PTR_HST_BAD_COMMAND 4'd1
`define PTR_HST_BAD_INDEX 4'd2
`define PTR_HST_NOT_FOUND 4'd3
`define PTR_HST_ECC 4'd4
`define PTR_HST_REFUSED 4'd5
`define PTR_HST_BUSY 4'd6

// Host op bus widths
`define PTR_HOST_INDEX_W 20
`define PTR_HOST_KEY_W 16
`define PTR_HOST_DATA_W 256

// Fault causes
`define PTR_CAUSE_W 8
`define PTR_CAUSE_NONE 8'h00
`define PTR_CAUSE_ECC_SINGLE 8'h01
`define PTR_CAUSE_ECC_DOUBLE 8'h02
`define PTR_CAUSE_FB_GAP 8'h03
`define PTR_CAUSE_FB_UNMATCHED 8'h04
`define PTR_CAUSE_FB_OVERFILL 8'h05
`define PTR_CAUSE_FB_ACCOUNT 8'h06
`define PTR_CAUSE_AGE_EXPIRED 8'h07
`define PTR_CAUSE_SLOT_LOST 8'h08
`define PTR_CAUSE_AGE_LOST 8'h09
`define PTR_CAUSE_POSITION_FULL 8'h0A
`define PTR_CAUSE_FB_MALFORMED 8'h0B
`define PTR_CAUSE_FB_SESSION 8'h0C

// Fault event bus, one per source unit. A corrected-error event carries in
// WORDS the number of words it corrected, which CNT_ECC_SINGLE adds up.
`define PTR_FAULT_ENTRY_W 20
`define PTR_FAULT_WORDS_W 6
`define PTR_FAULT_W 56
`define PTR_FAULT_VALID 55
`define PTR_FAULT_GLOBAL 54
`define PTR_FAULT_WORDS 53:48
`define PTR_FAULT_ONE_WORD 6'd1
`define PTR_FAULT_CAUSE 47:40
`define PTR_FAULT_TABLE 39:36
`define PTR_FAULT_ACCOUNT 35:20
`define PTR_FAULT_ENTRY 19:0

// APB register map (byte addresses)
`define PTR_REG_ID 16'h0000
`define PTR_REG_NUM_SESSIONS 16'h0004
`define PTR_REG_NUM_INSTRUMENTS 16'h0008
`define PTR_REG_NUM_ORDERS 16'h000C
`define PTR_REG_STATUS 16'h0010
`define PTR_REG_CONTROL 16'h0014
`define PTR_REG_IRQ_STATUS 16'h0018
`define PTR_REG_IRQ_ENABLE 16'h001C
`define PTR_REG_AGE_TIMEOUT 16'h0020
`define PTR_REG_CYCLE_LO 16'h0024
`define PTR_REG_CYCLE_HI 16'h0028
`define PTR_REG_TBL_CMD 16'h0040
`define PTR_REG_TBL_INDEX 16'h0044
`define PTR_REG_TBL_KEY 16'h0048
`define PTR_REG_TBL_STATUS 16'h004C
`define PTR_REG_TBL_DATA 16'h0060
`define PTR_REG_MC_CMD 16'h0080
`define PTR_REG_MC_STATUS 16'h0084
`define PTR_REG_RECOVER_CMD 16'h0088
`define PTR_REG_RECOVER_STATUS 16'h008C
`define PTR_REG_SESSION_RESET 16'h0090
`define PTR_REG_CNT_ORD_RX 16'h00C0
`define PTR_REG_CNT_FORWARDED 16'h00C4
`define PTR_REG_CNT_REJECTED 16'h00C8
`define PTR_REG_CNT_GEN_CANCEL 16'h00CC
`define PTR_REG_CNT_FB_RX 16'h00D0
`define PTR_REG_CNT_ECC_SINGLE 16'h00D4
`define PTR_REG_CNT_ECC_DOUBLE 16'h00D8
`define PTR_REG_CNT_FAULTS 16'h00DC
`define PTR_REG_CNT_LOG_OVERFLOW 16'h00E0
`define PTR_REG_ERRLOG_STATUS 16'h0100
`define PTR_REG_ERRLOG_CAUSE 16'h0104
`define PTR_REG_ERRLOG_ENTRY 16'h0108
`define PTR_REG_ERRLOG_TIME_LO 16'h010C
`define PTR_REG_ERRLOG_TIME_HI 16'h0110
`define PTR_REG_ERRLOG_POP 16'h0114
`define PTR_REG_SESSION_KILL 16'h1000
`define PTR_REG_ACCOUNT_KILL 16'h1800
`define PTR_REG_REJECT_NEW 16'h2000
`define PTR_REG_MC_SESSION_PENDING 16'h2800
`define PTR_REG_MC_ACCOUNT_PENDING 16'h3000

`define PTR_ID_VALUE 32'h5054_5201

// Register fields
`define PTR_STATUS_INIT_DONE 0
`define PTR_STATUS_ACTIVE_BANK 1
`define PTR_STATUS_CMD_BUSY 2
`define PTR_STATUS_GLOBAL_REJECT_NEW 3
`define PTR_STATUS_GLOBAL_KILL 4
`define PTR_STATUS_MC_BUSY 5
`define PTR_STATUS_LOG_NONEMPTY 6
`define PTR_CONTROL_GLOBAL_KILL 0
`define PTR_IRQ_FAULT 0
`define PTR_IRQ_LOG_OVERFLOW 1
`define PTR_IRQ_CMD_DONE 2
`define PTR_IRQ_MC_DONE 3
`define PTR_IRQ_INIT_DONE 4
`define PTR_IRQ_W 5
`define PTR_ERRLOG_DEPTH 16

// Unit order in the packed init, response and fault vectors of ptr_ctl
`define PTR_UNITS 7
`define PTR_U_INGRESS 0
`define PTR_U_REF 1
`define PTR_U_CHK 2
`define PTR_U_EXP 3
`define PTR_U_ORD 4
`define PTR_U_FB 5
`define PTR_U_EGRESS 6

// Fixed pipeline offsets from the first beat (c0)
`define PTR_C_SLOT 1
`define PTR_C_SESSION 4
`define PTR_C_FIELDS 4
`define PTR_C_REF 7
`define PTR_C_FORMAT 9
`define PTR_C_OP 12
`define PTR_C_X1 15
`define PTR_C_X2 16
`define PTR_C_OUTCOME 17
`define PTR_C_LOAD 23
`define PTR_C_OUT 24

`endif
