/* Butuan-PF register map: byte offsets, field masks and shifts, reset values */
#ifndef BPF_REGS_H
#define BPF_REGS_H

/* APB-domain registers, no wait states */
#define BPF_ID                          0x000u
#define BPF_ID_RESET                    0x42504601u

#define BPF_BUILD                       0x004u
#define BPF_BUILD_LINKS_SHIFT           0u
#define BPF_BUILD_LINKS_MASK            0x000000FFu
#define BPF_BUILD_REGIONS_SHIFT         8u
#define BPF_BUILD_REGIONS_MASK          0x0000FF00u
#define BPF_BUILD_RESET_SMALL           0x00000306u
#define BPF_BUILD_RESET_LARGE           0x00000910u

/* CTRL bits are write-1-pulse and read as zero */
#define BPF_CTRL                        0x008u
#define BPF_CTRL_RESET                  0x00000000u
#define BPF_CTRL_COMMIT_SHIFT           0u
#define BPF_CTRL_COMMIT_MASK            0x00000001u
#define BPF_CTRL_RESYNC_SHIFT           1u
#define BPF_CTRL_RESYNC_MASK            0x00000002u
#define BPF_CTRL_CLEAR_SHIFT            2u
#define BPF_CTRL_CLEAR_MASK             0x00000004u

/* STATUS: COMMIT_PENDING and CONFIG_LOST read-only, ABORT_CORE write-1-to-clear */
#define BPF_STATUS                      0x00Cu
#define BPF_STATUS_RESET                0x00000000u
#define BPF_STATUS_COMMIT_PENDING_SHIFT 0u
#define BPF_STATUS_COMMIT_PENDING_MASK  0x00000001u
#define BPF_STATUS_ABORT_CORE_SHIFT     1u
#define BPF_STATUS_ABORT_CORE_MASK      0x00000002u
#define BPF_STATUS_CONFIG_LOST_SHIFT    2u
#define BPF_STATUS_CONFIG_LOST_MASK     0x00000004u

#define BPF_LINK_MASK                   0x010u
#define BPF_LINK_MASK_RESET             0x00000000u
#define BPF_LINK_MASK_LINKS_SHIFT       0u
#define BPF_LINK_MASK_LINKS_MASK        0x0000FFFFu

/* Shadow registers, locked while STATUS.COMMIT_PENDING is set */
#define BPF_TIMING                      0x014u
#define BPF_TIMING_RESET                0x00000000u
#define BPF_TIMING_FRAME_OFFSET_SHIFT   0u
#define BPF_TIMING_FRAME_OFFSET_MASK    0x0000007Fu
#define BPF_TIMING_BX_OFFSET_SHIFT      16u
#define BPF_TIMING_BX_OFFSET_MASK       0x0FFF0000u

#define BPF_LINK_QUAL                   0x018u
#define BPF_LINK_QUAL_RESET             0x00000404u
#define BPF_LINK_QUAL_QUAL_COUNT_SHIFT  0u
#define BPF_LINK_QUAL_QUAL_COUNT_MASK   0x000000FFu
#define BPF_LINK_QUAL_ERR_LIMIT_SHIFT   8u
#define BPF_LINK_QUAL_ERR_LIMIT_MASK    0x0000FF00u

#define BPF_VTX_CUT                     0x01Cu
#define BPF_VTX_CUT_RESET               0x00080001u
#define BPF_VTX_CUT_QUAL_MIN_SHIFT      0u
#define BPF_VTX_CUT_QUAL_MIN_MASK       0x00000007u
#define BPF_VTX_CUT_PT_MIN_SHIFT        16u
#define BPF_VTX_CUT_PT_MIN_MASK         0xFFFF0000u

#define BPF_VTX_SAT                     0x020u
#define BPF_VTX_SAT_RESET               400u
#define BPF_VTX_SAT_PT_SHIFT            0u
#define BPF_VTX_SAT_PT_MASK             0x0000FFFFu

#define BPF_LINK_LIMIT                  0x024u
#define BPF_LINK_LIMIT_RESET            0x0014141Eu
#define BPF_LINK_LIMIT_HAD_SHIFT        0u
#define BPF_LINK_LIMIT_HAD_MASK         0x000000FFu
#define BPF_LINK_LIMIT_EM_SHIFT         8u
#define BPF_LINK_LIMIT_EM_MASK          0x0000FF00u
#define BPF_LINK_LIMIT_MU_SHIFT         16u
#define BPF_LINK_LIMIT_MU_MASK          0x00FF0000u

#define BPF_PU_ZCUT                     0x028u
#define BPF_PU_ZCUT_RESET               20u
#define BPF_PU_ZCUT_CUT_SHIFT           0u
#define BPF_PU_ZCUT_CUT_MASK            0x000003FFu

#define BPF_NEUTRAL_PT_MIN              0x02Cu
#define BPF_NEUTRAL_PT_MIN_RESET        4u
#define BPF_NEUTRAL_PT_MIN_PT_SHIFT     0u
#define BPF_NEUTRAL_PT_MIN_PT_MASK      0x0000FFFFu

/* DISP_D0 is the threshold on |d0| with -1024 taken as 1023, so 1023 flags no track */
#define BPF_DISP_D0                     0x030u
#define BPF_DISP_D0_RESET               1023u
#define BPF_DISP_D0_D0_SHIFT            0u
#define BPF_DISP_D0_D0_MASK             0x000003FFu

#define BPF_DISP_ZCUT                   0x034u
#define BPF_DISP_ZCUT_RESET             200u
#define BPF_DISP_ZCUT_CUT_SHIFT         0u
#define BPF_DISP_ZCUT_CUT_MASK          0x000003FFu

/* Per eta bin, i = 0 to 7 */
#define BPF_PU_ETA_BINS                 8u
#define BPF_PU_MEDIAN(i)                (0x040u + 4u * (unsigned)(i))
#define BPF_PU_MEDIAN_RESET             0x00040000u
#define BPF_PU_MEDIAN_VALUE_SHIFT       0u
#define BPF_PU_MEDIAN_VALUE_MASK        0x00FFFFFFu
#define BPF_PU_INVRMS(i)                (0x060u + 4u * (unsigned)(i))
#define BPF_PU_INVRMS_RESET             0x00002000u
#define BPF_PU_INVRMS_VALUE_SHIFT       0u
#define BPF_PU_INVRMS_VALUE_MASK        0x0000FFFFu

#define BPF_JET_SEED_PT                 0x080u
#define BPF_JET_SEED_PT_RESET           8u
#define BPF_JET_SEED_PT_PT_SHIFT        0u
#define BPF_JET_SEED_PT_PT_MASK         0x0000FFFFu
#define BPF_JET_PT_MIN                  0x084u
#define BPF_JET_PT_MIN_RESET            60u
#define BPF_JET_PT_MIN_PT_SHIFT         0u
#define BPF_JET_PT_MIN_PT_MASK          0x0000FFFFu

/* TAU_SIGNAL_DR2 reads back as written, and the datapath takes values above 8403 as 8403 */
#define BPF_TAU_SIGNAL_DR2              0x088u
#define BPF_TAU_SIGNAL_DR2_RESET        525u
#define BPF_TAU_SIGNAL_DR2_DR2_SHIFT    0u
#define BPF_TAU_SIGNAL_DR2_DR2_MASK     0x0000FFFFu
#define BPF_TAU_SIGNAL_DR2_MAX          8403u
#define BPF_TAU_PT_MIN                  0x08Cu
#define BPF_TAU_PT_MIN_RESET            80u
#define BPF_TAU_PT_MIN_PT_SHIFT         0u
#define BPF_TAU_PT_MIN_PT_MASK          0x0000FFFFu
#define BPF_TAU_PI0_PT                  0x090u
#define BPF_TAU_PI0_PT_RESET            10u
#define BPF_TAU_PI0_PT_PT_SHIFT         0u
#define BPF_TAU_PI0_PT_PT_MASK          0x0000FFFFu
#define BPF_TAU_ISO                     0x094u
#define BPF_TAU_ISO_RESET               64u
#define BPF_TAU_ISO_RATIO_SHIFT         0u
#define BPF_TAU_ISO_RATIO_MASK          0x0000FFFFu

/* Per resolution bin, i = 0 to 63 */
#define BPF_RES_BINS                    64u
#define BPF_RES_THR(i)                  (0x100u + 4u * (unsigned)(i))
#define BPF_RES_THR_RESET               16u
#define BPF_RES_THR_VALUE_SHIFT         0u
#define BPF_RES_THR_VALUE_MASK          0x0000FFFFu

/* Core-domain registers, read-only, read with wait states. Counters reset to 0. */
#define BPF_CORE_BASE                   0x400u

#define BPF_CORE_STATUS                 0x400u
#define BPF_CORE_STATUS_RESET           0x00000000u
#define BPF_CORE_STATUS_EPOCH_SHIFT     0u
#define BPF_CORE_STATUS_EPOCH_MASK      0x00000001u
#define BPF_CORE_STATUS_RUNNING_SHIFT   1u
#define BPF_CORE_STATUS_RUNNING_MASK    0x00000002u
#define BPF_CORE_STATUS_RESYNC_SHIFT    2u
#define BPF_CORE_STATUS_RESYNC_MASK     0x00000004u
#define BPF_CORE_STATUS_ABORT_APB_SHIFT 3u
#define BPF_CORE_STATUS_ABORT_APB_MASK  0x00000008u

#define BPF_LINK_STATE                  0x404u
#define BPF_LINK_STATE_RESET            0x00000000u
#define BPF_LINK_STATE_SHIFT(l)         (2u * (unsigned)(l))
#define BPF_LINK_STATE_MASK(l)          (3u << BPF_LINK_STATE_SHIFT(l))
#define BPF_LINK_STATE_DOWN             0u
#define BPF_LINK_STATE_HUNTING          1u
#define BPF_LINK_STATE_QUALIFYING       2u
#define BPF_LINK_STATE_ACTIVE           3u

/* Link l = 0 to 15; links the build does not have read as zero */
#define BPF_LINK_COUNT(l, c)            (0x500u + 16u * (unsigned)(l) + 4u * (unsigned)(c))
#define BPF_LINK_COUNT_CRC              0u
#define BPF_LINK_COUNT_ID               1u
#define BPF_LINK_COUNT_MISSING          2u
#define BPF_LINK_COUNT_LOCK_LOST        3u

/* Region r = 0 to 8, kind k, x = 0 core truncations or 1 halo drops */
#define BPF_REGION_COUNT(r, k, x) \
  (0x600u + 32u * (unsigned)(r) + 8u * (unsigned)(k) + 4u * (unsigned)(x))
#define BPF_KIND_TRACK                  0u
#define BPF_KIND_HADRONIC               1u
#define BPF_KIND_EM                     2u
#define BPF_KIND_MUON                   3u
#define BPF_REGION_COUNT_CORE_TRUNC     0u
#define BPF_REGION_COUNT_HALO_DROP      1u

#define BPF_EB_CORRECTED                0x720u
#define BPF_EB_UNCORRECTABLE            0x724u
#define BPF_CB_CORRECTED                0x728u
#define BPF_CB_UNCORRECTABLE            0x72Cu
#define BPF_OB_CORRECTED                0x730u
#define BPF_OB_UNCORRECTABLE            0x734u
#define BPF_SKIPPED                     0x740u
#define BPF_RESYNCS                     0x744u
#define BPF_BC0_ERRORS                  0x748u
#define BPF_EVENTS                      0x74Cu
#define BPF_JET_OVERFLOW                0x750u
#define BPF_TAU_OVERFLOW                0x754u

#define BPF_COUNTER_RESET               0x00000000u
#define BPF_COUNTER_MAX                 0xFFFFFFFFu

#endif
