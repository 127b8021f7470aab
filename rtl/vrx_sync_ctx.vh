// Channel context and job plan layouts of the vrx_sync units
`ifndef VRX_SYNC_CTX_VH
`define VRX_SYNC_CTX_VH

// Channel context, one word per channel
`define VRX_CTX_OPEN 0
`define VRX_CTX_RESERVED 1
`define VRX_CTX_SEQUENCE 33:2
`define VRX_CTX_PHASE 65:34
`define VRX_CTX_SENT 76:66
`define VRX_CTX_POS 83:77
`define VRX_CTX_PAD 84
`define VRX_CTX_HDR 110:85
`define VRX_CTX_HDR_LSB 85
`define VRX_CTX_OFFSET 142:111
`define VRX_CTX_CAP_TS 206:143
`define VRX_CTX_SNR 222:207
`define VRX_CTX_RSSI 238:223
`define VRX_CTX_T 251:239
`define VRX_CTX_F 264:252
`define VRX_CTX_D1_EXP 268:265
`define VRX_CTX_D1_POWER 300:269
`define VRX_CTX_D1_BIN 312:301
`define VRX_CTX_SUM_EXP 316:313
`define VRX_CTX_SUM_PEAK 352:317
`define VRX_CTX_SUM_TOTAL 400:353
`define VRX_CTX_RUN_SUM 405:401
`define VRX_CTX_B0 417:406
`define VRX_CTX_COUNT 421:418
`define VRX_CTX_SLOT 434:422
`define VRX_CTX_START 466:435
`define VRX_CTX_LLR_SHIFT 471:467
`define VRX_CTX_EQ 472
`define VRX_CTX_LOG2K 474:473
`define VRX_CTX_S2 486:475
`define VRX_CTX_S1 498:487
`define VRX_CTX_RATE 500:499
`define VRX_CTX_SF 504:501
`define VRX_CTX_PRE_POWER 536:505
`define VRX_CTX_PRE_EXP 540:537
`define VRX_CTX_PRE_LIMIT 544:541
`define VRX_CTX_CAP_RUN 547:545
`define VRX_CTX_CAP_BIN 559:548
`define VRX_CTX_STATE 562:560
`define VRX_CTX_STATE_LSB 560
`define VRX_CTX_W 563

// Next job and side effects decided by a step unit
`define VRX_PLAN_DIST 14:0
`define VRX_PLAN_TYPE 17:15
`define VRX_PLAN_MODE 19:18
`define VRX_PLAN_LAST 20
`define VRX_PLAN_TRAIN 21
`define VRX_PLAN_RESERVE 29:22
`define VRX_PLAN_BURST 30
`define VRX_PLAN_BURST_TYPE 32:31
`define VRX_PLAN_END_STATUS 40:33
`define VRX_PLAN_RELEASE 41
`define VRX_PLAN_NOTE 49:42
`define VRX_PLAN_NOTE_LSB 42
`define VRX_PLAN_NEED_OFFSET 50
`define VRX_PLAN_CAP_WORK 76:51
`define VRX_PLAN_W 77

// Notes, one bit each, turned into event pulses at the store step
`define VRX_NOTE_DETECT 0
`define VRX_NOTE_SYNC_FAIL 1
`define VRX_NOTE_HEADER_ERROR 2
`define VRX_NOTE_PACKET 3
`define VRX_NOTE_END_OVERFLOW 4
`define VRX_NOTE_END_OVERRUN 5
`define VRX_NOTE_PACKET_END 6
`define VRX_NOTE_CAPTURE 7
`define VRX_NOTE_W 8

`endif
