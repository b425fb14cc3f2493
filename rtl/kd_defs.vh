// Shared widths, encodings, record layouts and register offsets of Kaltern-DBA.
`ifndef KD_DEFS_VH
`define KD_DEFS_VH

// SIZES
`define KD_NLINK          256
`define KD_NONU           128
`define KD_LINK_W         8
`define KD_ONU_W          7
`define KD_LLID_W         15
`define KD_TIME_W         32
`define KD_Q_W            24     // demands, grants, budgets in TQ
`define KD_WEIGHT_W       8
`define KD_RECIP_W        16
`define KD_RTT_W          16
`define KD_OH_W           16     // one per-ONU overhead field
`define KD_SERIAL_W       8
`define KD_EPOCH_W        8
`define KD_CYCLE_W        16
`define KD_CNT_W          32
`define KD_REC_W          128
`define KD_AXIL_AW        12
`define KD_AXIL_DW        32

// Largest RAM wrapper array kept in flops in the ASAP7 build. A reduced build lowers it by its
// own size factor, so that every array that is a macro at full size stays a macro.
`ifndef KD_RAM_FLOP_BITS
`define KD_RAM_FLOP_BITS  4096
`endif

// Longest time the MAC may hold m_gate_tready low, in clocks
`define KD_GATE_STALL_MAX 128
// Latency from kd_tl placement to the m_gate handshake, in TQ, used by the commit check
`define KD_TL_OUT_LAT_TQ  8

// LINK STATES
`define KD_ST_W           3
`define KD_ST_FREE        3'd0
`define KD_ST_RANGING     3'd1
`define KD_ST_ACTIVE      3'd2
`define KD_ST_DRAINING    3'd3
`define KD_ST_QUARANTINED 3'd4

// ALLOCATION MODES
`define KD_MODE_W         2
`define KD_MODE_LIMITED   2'd0
`define KD_MODE_WEIGHTED  2'd1
`define KD_MODE_TIERED    2'd2

// REQUEST KINDS (kd_rpt to kd_alloc)
`define KD_KIND_W         2
`define KD_KIND_REPORT    2'd0
`define KD_KIND_RETIRE    2'd1   // re-poll, window retired without a REPORT
`define KD_KIND_CANCEL    2'd2   // re-poll, grant cancelled in kd_gq
`define KD_KIND_START     2'd3   // re-poll, link (re)started: ranged, unblocked, time load, enable

// s_rpt RECORD
`define KD_RT_W           4
`define KD_RT_REPORT      4'd1
`define KD_RT_REG_REQ     4'd2
`define KD_RT_REG_ACK     4'd3
`define KD_R_TYPE         127:124
`define KD_R_FLAGS        123:120
`define KD_R_LINK         119:112
`define KD_R_LLID         110:96
`define KD_R_QBYTES       95:64
`define KD_R_MAC          111:64
`define KD_R_TSTAMP       63:32
`define KD_R_RXTIME       31:0
`define KD_R_FLAG_NACK    120     // REGISTER_ACK refused by the ONU

// s_burst RECORD
`define KD_BT_BURST       4'd1
`define KD_B_TYPE         127:124
`define KD_B_CONT         123     // continuation of the same ONU's previous segment
`define KD_B_UNKNOWN      122     // source not decoded
`define KD_B_STATUS       121:120
`define KD_B_LINK         119:112
`define KD_B_USED         87:64
`define KD_B_START        63:32
`define KD_B_END          31:0
`define KD_BS_OK          2'd0
`define KD_BS_COLLISION   2'd1
`define KD_BS_ERROR       2'd2

// m_gate RECORD
`define KD_GT_W           4
`define KD_GT_GATE        4'd1
`define KD_GT_DISC        4'd2
`define KD_GT_RANGE       4'd3
`define KD_GT_REGISTER    4'd4
`define KD_GT_DEREGISTER  4'd5
`define KD_G_TYPE         127:124
`define KD_G_BUNDLE       123
`define KD_G_LINK         119:112
`define KD_G_LLID         110:96
`define KD_G_ONU          94:88
`define KD_G_SERIAL       87:80
`define KD_G_START        63:32   // ONU transmit start, S - RTT
`define KD_G_LENGTH       31:0    // E - S
`define KD_LLID_BCAST     15'h7fff

// m_map RECORD (framed build)
// Entries use the m_gate record types, the header has a type of its own.
`define KD_MT_HEADER      4'd8
`define KD_M_TYPE         127:124
`define KD_M_BUNDLE       123     // bundle follower, no start overhead
`define KD_M_MORE         122     // the window continues in the next frame
`define KD_M_CONT         121     // the window was split at this frame's start
`define KD_M_LINK         119:112
`define KD_M_LLID         110:96
`define KD_M_ONU          94:88
`define KD_M_SERIAL       87:80
`define KD_M_RTT          79:64   // round-trip time the window was placed with
`define KD_M_START        63:32   // S, at the OLT receiver
`define KD_M_STOP         31:0    // E
`define KD_M_COUNT        111:96  // header: entries that follow
`define KD_M_FRAME        95:64   // header: frame number
`define KD_M_FSTART       63:32   // header: frame start
`define KD_M_FLEN         31:0    // header: frame length

// LINK CONFIGURATION WORD (kd_ctx, 128 bits)
`define KD_LC_W           128
`define KD_LC_LLID        14:0
`define KD_LC_ONU         22:16
`define KD_LC_WEIGHT      31:24
`define KD_LC_F           55:32
`define KD_LC_EN          63
`define KD_LC_A           87:64
`define KD_LC_P           119:96
`define KD_LC_RECIP_LO    127:120 // reciprocal of weight, low part
`define KD_LC_RECIP_HI    95:88   // reciprocal of weight, high part

// ONU PARAMETER WORD (kd_ctx, 80 bits)
`define KD_OP_W           80
`define KD_OP_GUARD       15:0
`define KD_OP_RPT         31:16
`define KD_OP_LON         47:32
`define KD_OP_LOFF        63:48
`define KD_OP_SYNC        79:64

// LINK DYNAMIC WORD (kd_ctx, 48 bits, written by kd_rpt and kd_disc)
`define KD_LD_W           48
`define KD_LD_RTT         15:0
`define KD_LD_DEMAND      39:16
`define KD_LD_RTTVALID    40

// LINK WINDOW WORD (kd_ctx, 64 bits, written by kd_tl)
`define KD_LW_W           64
`define KD_LW_START       31:0
`define KD_LW_END         63:32

// kd_ctx AUXILIARY ACCESS TARGETS
`define KD_TGT_W          2
`define KD_TGT_LINKCFG    2'd0
`define KD_TGT_ONU        2'd1
`define KD_TGT_DYN        2'd2
`define KD_TGT_WIN        2'd3   // read only
`define KD_AUX_DW         128

// PIPELINE REQUEST, kd_rpt to kd_alloc
`define KD_RQ_LINK        7:0
`define KD_RQ_ONU         14:8
`define KD_RQ_LLID        29:15
`define KD_RQ_KIND        31:30
`define KD_RQ_SERIAL      39:32   // serial of the window this request will open
`define KD_RQ_EPOCH       47:40
`define KD_RQ_CYCLE       63:48
`define KD_RQ_NEWCYC      64
`define KD_RQ_DEMAND      88:65
`define KD_RQ_RTT         104:89
`define KD_RQ_WEIGHT      112:105
`define KD_RQ_F           136:113
`define KD_RQ_A           160:137
`define KD_RQ_P           184:161
`define KD_RQ_RECIP       200:185
`define KD_RQ_UNSERVED    209:201 // active links other than this one not yet served in the cycle
`define KD_RQ_OP          289:210 // ONU parameter word
`define KD_RQ_SYNC        290     // level-table request: no grant, no token, no cycle
`define KD_RQ_LIVE        291     // the link counts in the level; clear to zero its entry
`define KD_RQ_W           292

// WATER LEVEL
// Level and keys are unsigned fixed point with 16 fraction bits.
`define KD_FRAC_W         16
`define KD_LEVEL_W        40      // 24 integer and 16 fraction bits
`define KD_LEVEL_INF      40'hff_ffff_ffff  // every excess demand fits
`define KD_CARRY_W        24      // share carry, 8 integer and 16 fraction bits
`define KD_SUM_W          32      // sums of demands and bases over every link
`define KD_WSUM_W         16      // sum of weights over every link

// LEVEL OPERATION, kd_alloc to kd_fair
`define KD_FO_LINK        7:0
`define KD_FO_DEMAND      31:8    // excess demand D, zero when not live
`define KD_FO_WEIGHT      39:32   // weight, zero when not live
`define KD_FO_BASE        63:40   // base amount, zero when not live
`define KD_FO_BUDGET      87:64   // cycle budget B of the request's epoch
`define KD_FO_SEARCH      88      // find the level after the update
`define KD_FO_SERVE       89      // the request is granted in the current cycle
`define KD_FO_NEWCYC      90      // the request opens a new cycle
`define KD_FO_W           91

// LEVEL RESULT, kd_fair to kd_alloc, one per operation with SEARCH set
`define KD_FL_LEVEL       39:0
`define KD_FL_RESERVE     71:40   // bases of live links not yet served in the cycle
`define KD_FL_W           72

// GRANT REQUEST, kd_alloc or kd_disc to kd_tl
`define KD_GR_TYPE        3:0     // m_gate record type
`define KD_GR_LINK        11:4
`define KD_GR_ONU         18:12
`define KD_GR_LLID        33:19
`define KD_GR_SERIAL      41:34
`define KD_GR_EPOCH       49:42
`define KD_GR_CYCLE       65:50
`define KD_GR_GRANT       89:66   // data quanta G
`define KD_GR_RTT         105:90
`define KD_GR_BUNDLE      106     // candidate bundle follower
`define KD_GR_OP          186:107 // ONU parameter word
`define KD_GR_W           187

// QUEUED GATE, kd_tl to kd_gq
`define KD_QG_TYPE        3:0
`define KD_QG_LINK        11:4
`define KD_QG_ONU         18:12
`define KD_QG_LLID        33:19
`define KD_QG_SERIAL      41:34
`define KD_QG_CYCLE       57:42
`define KD_QG_GRANT       81:58
`define KD_QG_BUNDLE      82
`define KD_QG_START       114:83  // ONU transmit start, S - RTT
`define KD_QG_LENGTH      146:115 // E - S
`define KD_QG_SHOWN       147     // follower whose leader the timeline has seen presented
`define KD_QG_LEAD_LINK   155:148 // a follower's leader, read by the checkers only
`define KD_QG_LEAD_SERIAL 163:156
`define KD_QG_DEADLINE    195:164 // top field
`define KD_QG_W           196

// RECLAIMED WINDOW, kd_tl to kd_bmon, uses the KD_CX_ layout

// PLACED WINDOW, kd_tl to kd_ctx, kd_disc and kd_bmon
`define KD_PW_TYPE        3:0
`define KD_PW_LINK        11:4
`define KD_PW_ONU         18:12
`define KD_PW_SERIAL      26:19
`define KD_PW_BUNDLE      27
`define KD_PW_START       59:28   // S, at the OLT receiver
`define KD_PW_END         91:60   // E
`define KD_PW_GRANT       115:92  // data quanta of the window or part
`define KD_PW_MORE        116     // framed build: a later part of the same window follows
`define KD_PW_TOL         132:117 // RX_TOLERANCE of the placement clock
`define KD_PW_W           133

// CANCELLED GATE, kd_gq to kd_tl, kd_alloc, kd_rpt and kd_bmon
`define KD_CX_TYPE        3:0
`define KD_CX_LINK        11:4
`define KD_CX_SERIAL      19:12
`define KD_CX_CYCLE       35:20
`define KD_CX_GRANT       59:36
`define KD_CX_W           60

// PRESENTED GATE, kd_gq or kd_map to kd_tl and kd_stat
`define KD_PR_LINK        7:0
`define KD_PR_SERIAL      15:8
`define KD_PR_GRANT       39:16   // data quanta G of the record
`define KD_PR_W           40

// MAP QUEUE RECORD, kd_tl to kd_map (framed build)
`define KD_MQ_TYPE        3:0
`define KD_MQ_LINK        11:4
`define KD_MQ_ONU         18:12
`define KD_MQ_LLID        33:19
`define KD_MQ_SERIAL      41:34
`define KD_MQ_GRANT       65:42   // data quanta of the part
`define KD_MQ_BUNDLE      66
`define KD_MQ_MORE        67
`define KD_MQ_CONT        68
`define KD_MQ_START       100:69  // S, at the OLT receiver
`define KD_MQ_STOP        132:101 // E
`define KD_MQ_RTT         148:133 // RTT the window was placed with
`define KD_MQ_FRAME       180:149 // number of the part's frame
`define KD_MQ_W           181

// WINDOW USE, kd_bmon to kd_stat
`define KD_US_LINK        7:0
`define KD_US_USED        31:8
`define KD_US_WASTED      55:32
`define KD_US_W           56

// FRAME TIMER, kd_frame to kd_tl, kd_map and kd_reg
// Frames C to CHANGE - 1 are LEN long and frames from CHANGE on NEXT_LEN long.
`define KD_FT_NUMBER      31:0    // earliest open frame C
`define KD_FT_START       63:32   // its start F_C
`define KD_FT_LEN         95:64
`define KD_FT_NEXT_LEN    127:96
`define KD_FT_CHANGE      159:128 // first frame of NEXT_LEN
`define KD_FT_W           160

// EVENT FIFO ENTRY (32 bits)
`define KD_EV_CODE        31:28
`define KD_EV_INFO        23:8
`define KD_EV_ID          7:0
`define KD_EVC_QUARANTINE 4'd1
`define KD_EVC_ROGUE      4'd2
`define KD_EVC_RANGE_FAIL 4'd3
`define KD_EVC_DRAIN_DONE 4'd4
`define KD_EVC_RANGED     4'd5
`define KD_EVC_OVERLAP    4'd6
`define KD_EVC_MISS_QUAR  4'd7    // quarantined after misses, info is the miss count
`define KD_EV_NSRC        5       // event sources into kd_reg
`define KD_EVS_RPT        0
`define KD_EVS_DISC       1
`define KD_EVS_CFG        2
`define KD_EVS_TL         3
`define KD_EVS_BMON       4

// COMMIT ERROR CAUSES
`define KD_CE_W           4
`define KD_CE_NONE        4'd0
`define KD_CE_BASE_SUM    4'd1    // sum of max(F + A, min_grant) over enabled links exceeds B
`define KD_CE_FA_PEAK     4'd2    // F + A exceeds a nonzero P
`define KD_CE_GMAX        4'd3    // Gmax exceeds B
`define KD_CE_WEIGHT      4'd4    // enabled link with weight zero
`define KD_CE_MARGIN      4'd5    // mac_margin exceeds gate_lead less the output latency
`define KD_CE_LOOKAHEAD   4'd6    // lookahead shorter than gate_lead + rtt_max + one cycle span
`define KD_CE_LIMITED_SUM 4'd7    // limited mode, sum of max(Gmax, min_grant) exceeds B
`define KD_CE_REBIND      4'd8    // ONU or LLID changed on a link that is not FREE
`define KD_CE_RTT_RANGE   4'd9    // rtt_min exceeds rtt_max
`define KD_CE_MODE        4'd10   // reserved mode value
`define KD_CE_MAP_LEAD    4'd11   // framed build, map_lead shorter than rtt_max + mac_margin + 16
`define KD_CE_FRAME_LEN   4'd12   // framed build, frame_len below KD_FRAME_LEN_MIN
`define KD_CE_DRAINING    4'd13   // a DRAINING link enabled in shadow

// GLOBAL PARAMETERS, each in its own 32-bit slot of the parameter vector
`define KD_NGP            21
`define KD_GP_VW          (32 * `KD_NGP)
`define KD_GP_MODE        0
`define KD_GP_GMAX        1
`define KD_GP_BUDGET      2
`define KD_GP_MIN_GRANT   3
`define KD_GP_QSCALE      4
`define KD_GP_GATE_LEAD   5
`define KD_GP_MAC_MARGIN  6
`define KD_GP_LOOKAHEAD   7
`define KD_GP_RTT_MIN     8
`define KD_GP_RTT_MAX     9
`define KD_GP_RX_TOL      10
`define KD_GP_DRIFT_LIMIT 11
`define KD_GP_MISS_TMO    12
`define KD_GP_MISS_LIMIT  13
`define KD_GP_RETRIES     14
`define KD_GP_DISC_PERIOD 15
`define KD_GP_DISC_OH     16
`define KD_GP_DISC_SPREAD 17
`define KD_GP_BACKOFF     18
`define KD_GP_FRAME_LEN   19
`define KD_GP_MAP_LEAD    20
// Field of one parameter in a parameter vector
`define KD_GP(vec, idx, width) vec[32*(idx) +: (width)]

// COUNTERS, one increment strobe each into kd_reg
`define KD_NCNT           36
`define KD_C_RPT_ACCEPT   0
`define KD_C_DROP_MALF    1
`define KD_C_DROP_DISABLE 2
`define KD_C_DROP_STATE   3
`define KD_C_DROP_TOKEN   4
`define KD_C_DROP_WINDOW  5
`define KD_C_DROP_LLID    6
`define KD_C_DROP_STALE   7
`define KD_C_DROP_DRIFT   8
`define KD_C_QUEUE_SAT    9
`define KD_C_GATE_SENT    10
`define KD_C_GATE_CANCEL  11
`define KD_C_OVERLAP      12
`define KD_C_BURST_DROP   13
`define KD_C_REPOLL       14
`define KD_C_COMMIT       15
`define KD_C_COMMIT_ERR   16
`define KD_C_RANGE_OK     17
`define KD_C_RANGE_FAIL   18
`define KD_C_DRAIN_DONE   19
`define KD_C_REG_REQ      20
`define KD_C_EVT_OVF      21
`define KD_C_REGF_OVF     22
`define KD_C_TIME_LOAD    23
`define KD_C_BURST_OK     24
`define KD_C_BURST_EARLY  25
`define KD_C_BURST_LATE   26
`define KD_C_BURST_MISS   27
`define KD_C_ROGUE        28
`define KD_C_MISS_QUAR    29
`define KD_C_DISC_OPEN    30
`define KD_C_DISC_COLL    31
`define KD_C_MAP_SENT     32
`define KD_C_MAP_LATE     33
`define KD_C_MAP_FULL     34
`define KD_C_FRAME_SPLIT  35

// INTERRUPT STATUS BITS
`define KD_IRQ_W          10
`define KD_IRQ_COMMIT     0
`define KD_IRQ_COMMIT_ERR 1
`define KD_IRQ_EVENT      2
`define KD_IRQ_REGFIFO    3
`define KD_IRQ_OVERLAP    4
`define KD_IRQ_DEADLINE   5
`define KD_IRQ_OVERFLOW   6
`define KD_IRQ_TIME_LOAD  7
`define KD_IRQ_ROGUE      8
`define KD_IRQ_QUARANTINE 9

// REGISTER OFFSETS (byte addresses)
`define KD_A_ID           12'h000
`define KD_A_VERSION      12'h004
`define KD_A_CTRL         12'h008
`define KD_A_BUILD        12'h00c
`define KD_A_COMMIT       12'h010
`define KD_A_COMMIT_STAT  12'h014
`define KD_A_CNT_CLEAR    12'h018
`define KD_A_IRQ_STATUS   12'h020
`define KD_A_IRQ_ENABLE   12'h024
`define KD_A_LINK_CMD     12'h030
`define KD_A_LINK_DATA0   12'h034
`define KD_A_LINK_DATA1   12'h038
`define KD_A_LINK_DATA2   12'h03c
`define KD_A_LINK_DATA3   12'h040
`define KD_A_LINK_STATUS  12'h044
`define KD_A_LINK_DYN     12'h048
`define KD_A_ONU_CMD      12'h050
`define KD_A_ONU_DATA0    12'h054
`define KD_A_ONU_DATA1    12'h058
`define KD_A_ONU_DATA2    12'h05c
`define KD_A_ONU_UNBLOCK  12'h060
`define KD_A_ONU_BLOCKED0 12'h064 // four words, ONUs 0 to 127
`define KD_A_REGF_STATUS  12'h080
`define KD_A_REGF_DATA0   12'h084
`define KD_A_REGF_DATA1   12'h088
`define KD_A_REGF_DATA2   12'h08c // reading it pops the entry
`define KD_A_EVT_STATUS   12'h090
`define KD_A_EVT_DATA     12'h094 // reading it pops the entry
`define KD_A_STAT_CMD     12'h0a0
`define KD_A_STAT_DATA0   12'h0a4 // six words, granted, used, wasted, low word first
`define KD_A_CYCLE_LAST   12'h0c0
`define KD_A_CYCLE_MIN    12'h0c4
`define KD_A_CYCLE_MAX    12'h0c8
`define KD_A_CYCLE_COUNT  12'h0cc
`define KD_A_UTIL_IVL     12'h0d0
`define KD_A_UTIL_GRANTED 12'h0d4
`define KD_A_UTIL_USED    12'h0d8
`define KD_A_UTIL_SEQ     12'h0dc
`define KD_A_FRAME_NUMBER 12'h0e0
`define KD_A_FRAME_START  12'h0e4
`define KD_A_SHADOW       12'h100 // 32 slots, global parameter i at +4i
`define KD_A_ACTIVE       12'h180 // 32 slots, read only
`define KD_A_COUNTER      12'h200 // KD_NCNT slots, read only

`define KD_ID_VALUE       32'h4b44_4241
`define KD_VERSION_VALUE  32'h0002_0000

// CONTROL REGISTER FIELDS
`define KD_CTRL_ENABLE    0

// TABLE COMMAND FIELDS (LINK_CMD, ONU_CMD)
`define KD_CMD_INDEX      7:0
`define KD_CMD_ACTIVE     8       // read the active copy instead of the shadow copy
`define KD_CMD_WRITE      9
`define KD_CMD_BUSY       31
`define KD_CMD_CLEAR      8       // STAT_CMD: clear the entry with the read

// Expected-window list of the burst monitor
`define KD_BMON_DEPTH     512
`define KD_BMON_JUDGE     8       // windows judged from the cursor window on

// Open discovery windows kept for the REGISTER_REQ check
`define KD_DISC_OPEN      8

// Statistics
`define KD_STAT_CNT_W     48
`define KD_STAT_W         144     // granted 47:0, used 95:48, wasted 143:96
`define KD_STAT_LAT       8       // clocks from the causing event to the counter update

// Frames and maps (framed build)
`define KD_MAP_DEPTH      256     // windows per frame
`define KD_MAP_STORE      512     // windows placed and not yet in a map
`define KD_MAP_MSG_DEPTH  32      // REGISTER and DEREGISTER records waiting for a map
`define KD_MAP_CLOSE_Q    4       // closed maps waiting to be sent
`define KD_MAP_CLOSE_LAT  16      // clocks from the close time to the header, m_map free
`define KD_FRAME_LEN_MIN  1024
`define KD_TL_SEARCH_MAX  100     // clocks from a part's search entry to its frame decision

// Registration FIFO depth and event FIFO depth
`define KD_REGF_DEPTH     16
`define KD_EVT_DEPTH      32

// kd_ctx read latency on every port, request to data, in clocks
`define KD_CTX_RD_LAT     2

`endif
