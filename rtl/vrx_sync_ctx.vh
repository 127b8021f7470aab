// Channel context and job plan layouts of the vrx_sync units
`ifndef VRX_SYNC_CTX_VH
`define VRX_SYNC_CTX_VH

// Channel context, one word per channel. Peaks and U' are kept in 2^-10 bin,
// FC and the down sum F_D + g + c in 2^-11, F and T in 2^-8. After a
// detection B0 holds R, and REF the sync-word reference bin r. HELD marks a
// first aligned window held as the first sync-word window, and HELD_Q keeps
// its Q for the next window. A held window has already moved U' by its
// Q - BIN. PAIR is the packet's path pair that every CSS job of the channel
// carries in AUX. FC holds s and then f_c while the down windows run, and
// g = U' - T_c, rounded to 2^-8 bin, from the end of the down windows on.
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
`define VRX_CTX_T 258:239
`define VRX_CTX_F 278:259
`define VRX_CTX_T_FLOOR 291:279
`define VRX_CTX_E1_EXP 295:292
`define VRX_CTX_E1_POWER 327:296
`define VRX_CTX_E1_PEAK 349:328
// The OFDM frequency nu, the slip count sigma and the slip level reuse the E1
// fields, which are dead from DF or E2 until the next E1. Each is written
// before it is read: nu on the record of TRAIN_INDEX 1, sigma and the level on
// the record of TRAIN_INDEX 3.
`define VRX_CTX_NU 327:296
`define VRX_CTX_SIGMA 335:328
`define VRX_CTX_SLIP_LEVEL 349:336
`define VRX_CTX_FC 373:350
`define VRX_CTX_T_C 386:374
`define VRX_CTX_EDGE 387
`define VRX_CTX_DOWN_SUM 413:388
`define VRX_CTX_SUM_EXP 417:414
`define VRX_CTX_SUM_PEAK 453:418
`define VRX_CTX_SUM_TOTAL 501:454
// EARLY reuses SUM_TOTAL, which is dead from the end of a detection or capture
// until the next search run starts afresh. E1 writes it and DF or E2 replaces
// it unless E1 gives F_D. A capture rewrites it, but then a new E1 comes before
// the next header check.
`define VRX_CTX_EARLY 484:454
`define VRX_CTX_RUN_SUM 517:502
`define VRX_CTX_B0 529:518
`define VRX_CTX_UPRIME 551:530
`define VRX_CTX_REF 563:552
`define VRX_CTX_COUNT 567:564
`define VRX_CTX_COUNT_LSB 564
`define VRX_CTX_SLOT 580:568
`define VRX_CTX_START 612:581
`define VRX_CTX_START_LSB 581
`define VRX_CTX_LLR_SHIFT 617:613
`define VRX_CTX_EQ 618
`define VRX_CTX_LOG2K 620:619
`define VRX_CTX_S2 632:621
`define VRX_CTX_S1 644:633
`define VRX_CTX_RATE 646:645
`define VRX_CTX_SF 650:647
`define VRX_CTX_PRE_POWER 682:651
`define VRX_CTX_PRE_EXP 686:683
`define VRX_CTX_PRE_LIMIT 690:687
`define VRX_CTX_CAP_RUN 693:691
`define VRX_CTX_CAP_BIN 705:694
`define VRX_CTX_STATE 708:706
`define VRX_CTX_STATE_LSB 706
`define VRX_CTX_HELD 709
`define VRX_CTX_HELD_Q 721:710
`define VRX_CTX_PAIR 726:722
`define VRX_CTX_W 727

// Widths of the fixed-point fields
`define VRX_CTX_FRAC_BITS 10
`define VRX_CTX_PEAK_W 22
`define VRX_CTX_RUN_SUM_W 16
`define VRX_CTX_OFF_W 20
`define VRX_CTX_T_ROUND_W 13
`define VRX_CTX_FC_W 24
`define VRX_CTX_DOWN_SUM_W 26

// Next job and side effects decided by a step unit
// BACK moves the window DIST samples behind the current one instead of ahead.
`define VRX_PLAN_DIST 14:0
`define VRX_PLAN_TYPE 17:15
`define VRX_PLAN_MODE 19:18
`define VRX_PLAN_LAST 20
`define VRX_PLAN_TRAIN 22:21
`define VRX_PLAN_BACK 23
`define VRX_PLAN_RESERVE 31:24
`define VRX_PLAN_BURST 32
`define VRX_PLAN_BURST_TYPE 34:33
`define VRX_PLAN_END_STATUS 42:35
`define VRX_PLAN_RELEASE 43
`define VRX_PLAN_NOTE 51:44
`define VRX_PLAN_NOTE_LSB 44
// PAIR queues the window after this one with it (D1 after E1, TRAIN_INDEX + 1)
`define VRX_PLAN_PAIR 52
`define VRX_PLAN_W 53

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
