#ifndef HBL_XGTC_REGS_H
#define HBL_XGTC_REGS_H

/* offsets within the framing sublayer's window, which hbl_onu places at
   HBL_XGTC_WINDOW */

#define HBL_XGTC_WINDOW                     0x1000u

/* register offsets */

#define HBL_XGTC_ID_OFFSET                  0x000u
#define HBL_XGTC_BUILD_OFFSET               0x004u
#define HBL_XGTC_CDC_STATUS_OFFSET          0x008u
#define HBL_XGTC_ONU_ID_OFFSET              0x100u
#define HBL_XGTC_IRQ_STATUS_OFFSET          0x104u
#define HBL_XGTC_IRQ_ENABLE_OFFSET          0x108u
#define HBL_XGTC_SNAPSHOT_OFFSET            0x10Cu
#define HBL_XGTC_FEC_CTRL_OFFSET            0x110u
#define HBL_XGTC_SN_DELAY_OFFSET            0x114u
#define HBL_XGTC_SN_PAIR_OFFSET             0x118u
#define HBL_XGTC_IND_OFFSET                 0x11Cu
#define HBL_XGTC_KEY_COMMIT_OFFSET          0x130u
#define HBL_XGTC_KEY_STATUS_OFFSET          0x134u
#define HBL_XGTC_PLOAM_RX_STATUS_OFFSET     0x140u
#define HBL_XGTC_PLOAM_RX_POP_OFFSET        0x144u
#define HBL_XGTC_PLOAM_TX_CTRL_OFFSET       0x148u
#define HBL_XGTC_PLOAM_TX_STATUS_OFFSET     0x14Cu

/* key staging words, word k below HBL_XGTC_KEY_DATA_WORDS; write only,
   they read 0 */

#define HBL_XGTC_KEY_DATA_OFFSET(k)         (0x120u + 4u * (k))
#define HBL_XGTC_KEY_DATA_WORDS             4u

/* PLOAM windows, word k */

#define HBL_XGTC_PLOAM_RX_DATA_OFFSET(k)    (0x180u + 4u * (k))
#define HBL_XGTC_PLOAM_TX_DATA_OFFSET(k)    (0x200u + 4u * (k))
#define HBL_XGTC_PLOAM_DEFAULT_OFFSET(k)    (0x240u + 4u * (k))
#define HBL_XGTC_PLOAM_MESSAGE_WORDS        12u
#define HBL_XGTC_PLOAM_RX_WINDOW_WORDS      14u

/* tables, for a below BUILD.alloc_ids and p below BUILD.xgem_ports */

#define HBL_XGTC_ALLOC_ENTRY_OFFSET(a)      (0x400u + 4u * (a))
#define HBL_XGTC_PORT_ENTRY_OFFSET(p)       (0x800u + 4u * (p))

/* counters, values as of the last snapshot */

#define HBL_XGTC_FRAMES_ACCEPTED_OFFSET     0x300u
#define HBL_XGTC_HLEND_CORRECTED_OFFSET     0x304u
#define HBL_XGTC_HLEND_FAILS_OFFSET         0x308u
#define HBL_XGTC_ALLOC_CORRECTED_OFFSET     0x30Cu
#define HBL_XGTC_ALLOC_FAILS_OFFSET         0x310u
#define HBL_XGTC_ALLOC_MATCHED_OFFSET       0x314u
#define HBL_XGTC_CHAIN_ORPHANS_OFFSET       0x318u
#define HBL_XGTC_FWI_OFFSET                 0x31Cu
#define HBL_XGTC_BURSTS_DROPPED_OFFSET      0x320u
#define HBL_XGTC_ALLOCS_DROPPED_OFFSET      0x324u
#define HBL_XGTC_PLOAM_RECEIVED_OFFSET      0x328u
#define HBL_XGTC_PLOAM_ERRORED_OFFSET       0x32Cu
#define HBL_XGTC_PLOAM_DROPPED_OFFSET       0x330u
#define HBL_XGTC_XGEM_DELIVERED_OFFSET      0x334u
#define HBL_XGTC_XGEM_ERRORED_OFFSET        0x338u
#define HBL_XGTC_XGEM_IDLE_OFFSET           0x33Cu
#define HBL_XGTC_XGEM_OTHER_PORT_OFFSET     0x340u
#define HBL_XGTC_XGEM_HDR_CORRECTED_OFFSET  0x344u
#define HBL_XGTC_XGEM_LOSS_HEC_OFFSET       0x348u
#define HBL_XGTC_XGEM_LOSS_ERRORED_OFFSET   0x34Cu
#define HBL_XGTC_XGEM_LOSS_PLI_OFFSET       0x350u
#define HBL_XGTC_GRANTS_REJECTED_OFFSET     0x354u
#define HBL_XGTC_PACKETS_BUILT_OFFSET       0x358u
#define HBL_XGTC_BURSTS_SENT_OFFSET         0x35Cu
#define HBL_XGTC_BURSTS_UNDERRUN_OFFSET     0x360u
#define HBL_XGTC_BURSTS_ABANDONED_OFFSET    0x364u
#define HBL_XGTC_LENGTH_MISMATCHES_OFFSET   0x368u
#define HBL_XGTC_BUDGET_CUTS_OFFSET         0x36Cu
#define HBL_XGTC_PLOAM_SENT_OFFSET          0x370u
#define HBL_XGTC_PLOAM_DEFAULT_SENT_OFFSET  0x374u
#define HBL_XGTC_SN_PAIRS_USED_OFFSET       0x378u
#define HBL_XGTC_COUNTERS                   31u

/* bursts lost after their packet was built, for T-CONT a below
   BUILD.alloc_ids, values as of the last snapshot */

#define HBL_XGTC_TCONT_LOST_OFFSET(a)       (0x380u + 4u * (a))

/* SDU bytes of those bursts' allocations of T-CONT a, the sum of the PLIs
   of their non-idle XGEM frames, values as of the last snapshot */

#define HBL_XGTC_TCONT_LOST_BYTES_OFFSET(a) (0x480u + 4u * (a))

/* decryption counters, values as of the last snapshot: frames decrypted
   with key slot s below HBL_XGTC_KEY_SLOTS, then the frames dropped for
   their key */

#define HBL_XGTC_XGEM_DECRYPTED_OFFSET(s)         (0x500u + 4u * (s))
#define HBL_XGTC_XGEM_DROP_KEY_RESERVED_OFFSET    0x510u
#define HBL_XGTC_XGEM_DROP_KEY_INVALID_OFFSET     0x514u
#define HBL_XGTC_XGEM_DROP_KEY_TYPE_OFFSET        0x518u
#define HBL_XGTC_XGEM_DECRYPT_COUNTERS            7u

/* reset values */

#define HBL_XGTC_ID_VALUE                   0x48580121u

/* ID */

#define HBL_XGTC_ID_PATCH_SHIFT             0u
#define HBL_XGTC_ID_PATCH_MASK              0x0000000Fu
#define HBL_XGTC_ID_MINOR_SHIFT             4u
#define HBL_XGTC_ID_MINOR_MASK              0x000000F0u
#define HBL_XGTC_ID_MAJOR_SHIFT             8u
#define HBL_XGTC_ID_MAJOR_MASK              0x0000FF00u
#define HBL_XGTC_ID_BLOCK_SHIFT             16u
#define HBL_XGTC_ID_BLOCK_MASK              0xFFFF0000u
#define HBL_XGTC_ID_BLOCK_XGTC              0x4858u
#define HBL_XGTC_ID_MAJOR_RELEASE           1u
#define HBL_XGTC_ID_MINOR_RELEASE           2u
#define HBL_XGTC_ID_PATCH_RELEASE           1u

/* BUILD */

#define HBL_XGTC_BUILD_XGEM_PORTS_SHIFT     0u
#define HBL_XGTC_BUILD_XGEM_PORTS_MASK      0x000000FFu
#define HBL_XGTC_BUILD_MAX_ALLOCS_SHIFT     8u
#define HBL_XGTC_BUILD_MAX_ALLOCS_MASK      0x0000FF00u
#define HBL_XGTC_BUILD_ALLOC_IDS_SHIFT      16u
#define HBL_XGTC_BUILD_ALLOC_IDS_MASK       0x003F0000u
#define HBL_XGTC_BUILD_PLOAM_RX_DEPTH_SHIFT 22u
#define HBL_XGTC_BUILD_PLOAM_RX_DEPTH_MASK  0x07C00000u
#define HBL_XGTC_BUILD_PLOAM_TX_DEPTH_SHIFT 27u
#define HBL_XGTC_BUILD_PLOAM_TX_DEPTH_MASK  0x78000000u

/* CDC_STATUS */

#define HBL_XGTC_CDC_STATUS_LINE_RESET_SHIFT 0u
#define HBL_XGTC_CDC_STATUS_LINE_RESET_MASK  0x00000001u
#define HBL_XGTC_CDC_STATUS_TIMEOUT_SHIFT    1u
#define HBL_XGTC_CDC_STATUS_TIMEOUT_MASK     0x00000002u
#define HBL_XGTC_CDC_STATUS_PENDING_SHIFT    2u
#define HBL_XGTC_CDC_STATUS_PENDING_MASK     0x00000004u

/* ONU_ID */

#define HBL_XGTC_ONU_ID_ONU_ID_SHIFT        0u
#define HBL_XGTC_ONU_ID_ONU_ID_MASK         0x000003FFu
#define HBL_XGTC_ONU_ID_VALID_SHIFT         31u
#define HBL_XGTC_ONU_ID_VALID_MASK          0x80000000u

/* IRQ_STATUS and IRQ_ENABLE */

#define HBL_XGTC_IRQ_HLEND_FAIL_SHIFT        0u
#define HBL_XGTC_IRQ_PLOAM_RECEIVED_SHIFT    1u
#define HBL_XGTC_IRQ_PLOAM_ERRORED_SHIFT     2u
#define HBL_XGTC_IRQ_PLOAM_RX_OVERFLOW_SHIFT 3u
#define HBL_XGTC_IRQ_ALLOC_FAIL_SHIFT        4u
#define HBL_XGTC_IRQ_CHAIN_ORPHAN_SHIFT      5u
#define HBL_XGTC_IRQ_FWI_SHIFT               6u
#define HBL_XGTC_IRQ_BURST_DROPPED_SHIFT     7u
#define HBL_XGTC_IRQ_ALLOCS_DROPPED_SHIFT    8u
#define HBL_XGTC_IRQ_XGEM_LOSS_SHIFT         9u
#define HBL_XGTC_IRQ_XGEM_ERRORED_SHIFT      10u
#define HBL_XGTC_IRQ_PLOAM_TX_REFUSED_SHIFT  11u
#define HBL_XGTC_IRQ_GRANT_REJECTED_SHIFT    12u
#define HBL_XGTC_IRQ_BURST_UNDERRUN_SHIFT    13u
#define HBL_XGTC_IRQ_BURST_ABANDONED_SHIFT   14u
#define HBL_XGTC_IRQ_LENGTH_MISMATCH_SHIFT   15u
#define HBL_XGTC_IRQ_BUDGET_CUT_SHIFT        16u
#define HBL_XGTC_IRQ_SN_PAIR_USED_SHIFT      17u
#define HBL_XGTC_IRQ_XGEM_KEY_DROP_SHIFT     18u
#define HBL_XGTC_IRQ_MASK                    0x0007FFFFu

/* SNAPSHOT */

#define HBL_XGTC_SNAPSHOT_TAKE_SHIFT        0u
#define HBL_XGTC_SNAPSHOT_TAKE_MASK         0x00000001u

/* FEC_CTRL, one bit for each BWmap burst profile */

#define HBL_XGTC_FEC_CTRL_FEC_ON_SHIFT      0u
#define HBL_XGTC_FEC_CTRL_FEC_ON_MASK       0x0000000Fu

/* SN_DELAY, the staged delay in 4-byte upstream words, committed with the
   staged PLOAM message by PLOAM_TX_CTRL.default */

#define HBL_XGTC_SN_DELAY_DELAY_SHIFT       0u
#define HBL_XGTC_SN_DELAY_DELAY_MASK        0x0000FFFFu

/* SN_PAIR, the pair in force; busy set means a commit would be refused */

#define HBL_XGTC_SN_PAIR_DELAY_SHIFT        0u
#define HBL_XGTC_SN_PAIR_DELAY_MASK         0x0000FFFFu
#define HBL_XGTC_SN_PAIR_BANK_SHIFT         16u
#define HBL_XGTC_SN_PAIR_BANK_MASK          0x00010000u
#define HBL_XGTC_SN_PAIR_BUSY_SHIFT         31u
#define HBL_XGTC_SN_PAIR_BUSY_MASK          0x80000000u

/* IND */

#define HBL_XGTC_IND_DYING_GASP_SHIFT       0u
#define HBL_XGTC_IND_DYING_GASP_MASK        0x00000001u
#define HBL_XGTC_IND_RESERVED_SHIFT         1u
#define HBL_XGTC_IND_RESERVED_MASK          0x000000FEu

/* KEY_COMMIT: copies the staged key into the slot with the valid bit, or
   clears the slot when valid is 0, and then clears the staged key */

#define HBL_XGTC_KEY_COMMIT_SLOT_SHIFT      0u
#define HBL_XGTC_KEY_COMMIT_SLOT_MASK       0x00000003u
#define HBL_XGTC_KEY_COMMIT_VALID_SHIFT     31u
#define HBL_XGTC_KEY_COMMIT_VALID_MASK      0x80000000u

/* KEY_STATUS, one valid bit for each key slot */

#define HBL_XGTC_KEY_STATUS_VALID_SHIFT     0u
#define HBL_XGTC_KEY_STATUS_VALID_MASK      0x0000000Fu

/* key slots: the first and second unicast keys, then the first and second
   broadcast keys */

#define HBL_XGTC_KEY_SLOTS                  4u
#define HBL_XGTC_KEY_SLOT_UNICAST_1         0u
#define HBL_XGTC_KEY_SLOT_UNICAST_2         1u
#define HBL_XGTC_KEY_SLOT_BROADCAST_1       2u
#define HBL_XGTC_KEY_SLOT_BROADCAST_2       3u

/* PLOAM receive window */

#define HBL_XGTC_PLOAM_RX_STATUS_COUNT_SHIFT 0u
#define HBL_XGTC_PLOAM_RX_STATUS_COUNT_MASK  0x0000001Fu
#define HBL_XGTC_PLOAM_RX_POP_POP_SHIFT      0u
#define HBL_XGTC_PLOAM_RX_POP_POP_MASK       0x00000001u
#define HBL_XGTC_PLOAM_RX_ERRORED_WORD       12u
#define HBL_XGTC_PLOAM_RX_ERRORED_SHIFT      31u
#define HBL_XGTC_PLOAM_RX_ERRORED_MASK       0x80000000u
#define HBL_XGTC_PLOAM_RX_SFC_HI_WORD        12u
#define HBL_XGTC_PLOAM_RX_SFC_HI_SHIFT       0u
#define HBL_XGTC_PLOAM_RX_SFC_HI_MASK        0x0007FFFFu
#define HBL_XGTC_PLOAM_RX_SFC_LO_WORD        13u

/* PLOAM transmit window */

#define HBL_XGTC_PLOAM_TX_CTRL_SEND_SHIFT    0u
#define HBL_XGTC_PLOAM_TX_CTRL_SEND_MASK     0x00000001u
#define HBL_XGTC_PLOAM_TX_CTRL_DEFAULT_SHIFT 1u
#define HBL_XGTC_PLOAM_TX_CTRL_DEFAULT_MASK  0x00000002u
#define HBL_XGTC_PLOAM_TX_STATUS_COUNT_SHIFT 0u
#define HBL_XGTC_PLOAM_TX_STATUS_COUNT_MASK  0x0000000Fu

/* ALLOC_ENTRY */

#define HBL_XGTC_ALLOC_ENTRY_ALLOC_ID_SHIFT     0u
#define HBL_XGTC_ALLOC_ENTRY_ALLOC_ID_MASK      0x00003FFFu
#define HBL_XGTC_ALLOC_ENTRY_RANDOM_DELAY_SHIFT 16u
#define HBL_XGTC_ALLOC_ENTRY_RANDOM_DELAY_MASK  0x00010000u
#define HBL_XGTC_ALLOC_ENTRY_VALID_SHIFT        31u
#define HBL_XGTC_ALLOC_ENTRY_VALID_MASK         0x80000000u

/* PORT_ENTRY */

#define HBL_XGTC_PORT_ENTRY_PORT_ID_SHIFT   0u
#define HBL_XGTC_PORT_ENTRY_PORT_ID_MASK    0x0000FFFFu
#define HBL_XGTC_PORT_ENTRY_OMCI_SHIFT      16u
#define HBL_XGTC_PORT_ENTRY_OMCI_MASK       0x00010000u
#define HBL_XGTC_PORT_ENTRY_KEY_TYPE_SHIFT  17u
#define HBL_XGTC_PORT_ENTRY_KEY_TYPE_MASK   0x00060000u
#define HBL_XGTC_KEY_TYPE_NONE              0u
#define HBL_XGTC_KEY_TYPE_UNICAST           1u
#define HBL_XGTC_KEY_TYPE_BROADCAST         2u
#define HBL_XGTC_KEY_TYPE_RESERVED          3u
#define HBL_XGTC_PORT_ENTRY_VALID_SHIFT     31u
#define HBL_XGTC_PORT_ENTRY_VALID_MASK      0x80000000u

#endif
