/* Pyroxenite-ICT register map */

#ifndef PXT_REGS_H
#define PXT_REGS_H

/* Identification and control */
#define PXT_ID                  0x0000u
#define PXT_ID_VALUE            0x50585431u
#define PXT_VERSION             0x0004u
#define PXT_VERSION_VALUE       0x00010003u
#define PXT_VERSION_MAJOR_SHIFT 16
#define PXT_VERSION_MAJOR_MASK  0xFFFF0000u
#define PXT_VERSION_MINOR_SHIFT 0
#define PXT_VERSION_MINOR_MASK  0x0000FFFFu
#define PXT_CTRL                0x0008u
#define PXT_CTRL_ENABLE         (1u << 0)
#define PXT_CTRL_COMMIT         (1u << 1)
#define PXT_STATUS              0x000Cu
#define PXT_STATUS_COMMIT_PENDING (1u << 0)
#define PXT_STATUS_FRAME_ACTIVE (1u << 1)
#define PXT_STATUS_TMPL_SET     (1u << 2)
#define PXT_STATUS_RING_BUSY    (1u << 3)
#define PXT_IRQ_STATUS          0x0010u
#define PXT_IRQ_ENABLE          0x0014u

/* Interrupt bits, for IRQ_STATUS and IRQ_ENABLE */
#define PXT_IRQ_FRAME_DONE      (1u << 0)
#define PXT_IRQ_MALFORMED       (1u << 1)
#define PXT_IRQ_OVERFLOW        (1u << 2)
#define PXT_IRQ_WRITE_ERROR     (1u << 3)
#define PXT_IRQ_ION_LOST        (1u << 4)
#define PXT_IRQ_REORDER         (1u << 5)
#define PXT_IRQ_ORDER_ACQUIRED  (1u << 6)
#define PXT_IRQ_CAL_ERROR       (1u << 7)
#define PXT_IRQ_CAND_OVERFLOW   (1u << 8)
#define PXT_IRQ_TMPL_REFUSED    (1u << 9)
#define PXT_IRQ_EVENT_DROPPED   (1u << 10)
#define PXT_IRQ_ALL             0x000007FFu

/* Shadow set, copied to the active set at the frame boundary after a commit */
#define PXT_SH_MODE             0x0040u
#define PXT_SH_TMPL             0x0044u
#define PXT_SH_PSF              0x0048u
#define PXT_SH_WIN_ORIGIN       0x004Cu
#define PXT_SH_WIN_SIZE         0x0050u
#define PXT_SH_ROT_CENTER_X     0x0054u
#define PXT_SH_ROT_CENTER_Y     0x0058u
#define PXT_SH_ROT_STEP         0x005Cu

/* Active set, read only, same layouts as the shadow set */
#define PXT_ACT_MODE            0x0060u
#define PXT_ACT_TMPL            0x0064u
#define PXT_ACT_PSF             0x0068u
#define PXT_ACT_WIN_ORIGIN      0x006Cu
#define PXT_ACT_WIN_SIZE        0x0070u
#define PXT_ACT_ROT_CENTER_X    0x0074u
#define PXT_ACT_ROT_CENTER_Y    0x0078u
#define PXT_ACT_ROT_STEP        0x007Cu

/* MODE fields */
#define PXT_MODE_SHIFT          0
#define PXT_MODE_MASK           0x00000003u
#define PXT_MODE_LINEAR         0u
#define PXT_MODE_2D             1u
#define PXT_MODE_ROTATE         2u
#define PXT_MODE_ION_COUNT_SHIFT 8
#define PXT_MODE_ION_COUNT_MASK (0x7Fu << 8)
#define PXT_MODE_SPECIES_SHIFT  16
#define PXT_MODE_SPECIES_MASK   (0x7u << 16)
#define PXT_MODE_FIT_ITERS_SHIFT 24
#define PXT_MODE_FIT_ITERS_MASK (0x7u << 24)

/* TMPL fields: template size of species n in bits 4n+3..4n */
#define PXT_TMPL_SIZE_SHIFT(n)  (4u * (n))

/* PSF fields: Q4.4 width of species n in bits 8n+7..8n */
#define PXT_PSF_WIDTH_SHIFT(n)  (8u * (n))

/* WIN_ORIGIN and WIN_SIZE fields */
#define PXT_WIN_X0_SHIFT        0
#define PXT_WIN_Y0_SHIFT        16
#define PXT_WIN_WIDTH_SHIFT     0
#define PXT_WIN_WIDTH_MASK      0x000003FFu
#define PXT_WIN_HEIGHT_SHIFT    16
#define PXT_WIN_HEIGHT_MASK     0x00FF0000u

/* ROT_CENTER_X and ROT_CENTER_Y: unsigned Q16.8 sensor coordinates.
   ROT_STEP: signed binary angle, 2^24 a turn */
#define PXT_ROT_CENTER_MASK     0x00FFFFFFu
#define PXT_ROT_STEP_MASK       0x00FFFFFFu
#define PXT_ROT_ANGLE_TURN      0x01000000u

/* Live parameters, sampled by each unit when it starts a frame */
#define PXT_CAL_CTRL            0x0080u
#define PXT_CAL_CTRL_MAP_ENABLE (1u << 0)
#define PXT_CAL_OFFSET          0x0084u
#define PXT_CAL_GAIN            0x0088u
#define PXT_DET_BOX             0x008Cu
#define PXT_DET_TAPS            0x0090u
#define PXT_DET_THRESHOLD       0x0094u
#define PXT_MATCH_THRESHOLD     0x0098u
#define PXT_TRACK_GAIN          0x009Cu
#define PXT_TRACK_GAIN_ALPHA_SHIFT 0
#define PXT_TRACK_GAIN_BETA_SHIFT 8
#define PXT_TRACK_COAST         0x00A0u
#define PXT_TRACK_COAST_SHIFT(n) (8u * (n))
#define PXT_TRACK_COAST_MASK    0xFFu
#define PXT_TRACK_COAST_NEVER   255u
#define PXT_ASSIGN_SKIP         0x00A4u
#define PXT_ASSIGN_SKIP_SITE_SHIFT 0
#define PXT_ASSIGN_SKIP_ION_SHIFT 16
#define PXT_ACQUIRE             0x00A8u
#define PXT_REORDER             0x00ACu
#define PXT_FIT_CONVERGE        0x00B0u

/* Calibration maps and bad-pixel list, live; addresses are multiples of 8 */
#define PXT_CAL_OFFSET_BASE     0x00E0u
#define PXT_CAL_GAIN_BASE       0x00E4u
#define PXT_CAL_STRIDE          0x00E8u
#define PXT_CAL_BAD_BASE        0x00ECu
#define PXT_CAL_BAD_COUNT       0x00F0u
#define PXT_CAL_ALIGN_MASK      0x00000007u
#define PXT_CAL_BAD_X_SHIFT     0
#define PXT_CAL_BAD_Y_SHIFT     16

/* Host ring */
#define PXT_RING_BASE           0x00C0u
#define PXT_RING_SLOTS          0x00C4u
#define PXT_RING_HEAD           0x00C8u
#define PXT_RING_TAIL           0x00CCu
#define PXT_RING_SLOT_BYTES     2048u

/* Counters, read only, cleared by reset, wrap at 2^32 */
#define PXT_CNT_FRAMES_SEEN     0x0100u
#define PXT_CNT_FRAMES_ACCEPTED 0x0104u
#define PXT_CNT_ABORT_SHORT_LINE 0x0108u
#define PXT_CNT_ABORT_LONG_LINE 0x010Cu
#define PXT_CNT_ABORT_MISSING_START 0x0110u
#define PXT_CNT_ABORT_SOF_MID_LINE 0x0114u
#define PXT_CNT_ABORT_LINE_COUNT 0x0118u
#define PXT_CNT_FLAGGED_PIXELS  0x011Cu
#define PXT_CNT_CAL_ERRORS      0x0120u
#define PXT_CNT_CAND_OVERFLOW   0x0124u
#define PXT_CNT_ION_OVERFLOW    0x0128u
#define PXT_CNT_RECORDS         0x012Cu
#define PXT_CNT_RECORD_OVERFLOW 0x0130u
#define PXT_CNT_WRITE_ERRORS    0x0134u
#define PXT_CNT_EVENTS_DROPPED  0x0138u
#define PXT_CNT_IONS_LOST       0x013Cu
#define PXT_CNT_REORDERS        0x0140u
#define PXT_CNT_TMPL_REFUSED    0x0144u
#define PXT_CNT_STATE_DROPPED   0x0148u
#define PXT_CNT_ROT_COASTED     0x014Cu
#define PXT_CNT_ROT_REJECTED    0x0150u
#define PXT_CNT_ROT_LOST        0x0154u

/* State discriminator, live; one field or word per species */
#define PXT_STATE_ENABLE        0x0180u
#define PXT_STATE_ENABLE_MASK   0x0000000Fu
#define PXT_STATE_APERTURE      0x0184u
#define PXT_STATE_APERTURE_SHIFT(n) (4u * (n))
#define PXT_STATE_APERTURE_MASK 0xFu
#define PXT_STATE_APERTURE_MAX  9u
#define PXT_STATE_WEIGHT        0x0188u
#define PXT_STATE_WEIGHT_SHIFT(n) (8u * (n))
#define PXT_STATE_WEIGHT_MASK   0xFFu
#define PXT_STATE_RATE          0x018Cu
#define PXT_STATE_RATE_SHIFT(n) (4u * (n))
#define PXT_STATE_RATE_MASK     0xFu
#define PXT_STATE_RATE_RESET    0x00002222u
#define PXT_STATE_DARK_BASE     0x0190u
#define PXT_STATE_DARK(n)       (PXT_STATE_DARK_BASE + 4u * (n))
#define PXT_STATE_BRIGHT_BASE   0x01A0u
#define PXT_STATE_BRIGHT(n)     (PXT_STATE_BRIGHT_BASE + 4u * (n))
#define PXT_STATE_LEVEL_MASK    0x000FFFFFu
#define PXT_STATE_LEVEL_SIGN    (1u << 19)
#define PXT_STATE_BAND_BASE     0x01B0u
#define PXT_STATE_BAND(n)       (PXT_STATE_BAND_BASE + 4u * (n))
#define PXT_STATE_BAND_LO_SHIFT 0
#define PXT_STATE_BAND_LO_MASK  0x0000FFFFu
#define PXT_STATE_BAND_HI_SHIFT 16
#define PXT_STATE_BAND_HI_MASK  0xFFFF0000u
#define PXT_STATE_SPECIES       4u

/* Micromotion estimator, live; one field or word per species */
#define PXT_MOTION_BASE_BASE    0x01C0u
#define PXT_MOTION_BASE(n)      (PXT_MOTION_BASE_BASE + 4u * (n))
#define PXT_MOTION_BASE_MASK    0x0000FFFFu
#define PXT_MOTION_BASE_RESET   0x00000000u
#define PXT_MOTION_CTRL         0x01D0u
#define PXT_MOTION_CTRL_ROUNDS_SHIFT 0
#define PXT_MOTION_CTRL_ROUNDS_MASK 0x00000003u
#define PXT_MOTION_CTRL_ROUNDS_MAX 2u
#define PXT_MOTION_CTRL_ENABLE_SHIFT 8
#define PXT_MOTION_CTRL_ENABLE_MASK 0x00000F00u
#define PXT_MOTION_CTRL_RESET   0x00000000u
#define PXT_MOTION_RATE         0x01D4u
#define PXT_MOTION_RATE_SHIFT(n) (4u * (n))
#define PXT_MOTION_RATE_MASK    0xFu
#define PXT_MOTION_RATE_MAX     7u
#define PXT_MOTION_RATE_RESET   0x00003333u
#define PXT_MOTION_CONVERGE     0x01D8u
#define PXT_MOTION_CONVERGE_MASK 0x0000FFFFu
#define PXT_MOTION_CONVERGE_RESET 0x00000040u
#define PXT_MOTION_LIMIT_BASE   0x01E0u
#define PXT_MOTION_LIMIT(n)     (PXT_MOTION_LIMIT_BASE + 4u * (n))
#define PXT_MOTION_LIMIT_MASK   0x00007FFFu
#define PXT_MOTION_LIMIT_RESET  0x00000040u

/* Rotating mode, live */
#define PXT_ROT_GAIN            0x01F0u
#define PXT_ROT_GAIN_MASK       0x000000FFu
#define PXT_ROT_GAIN_RESET      0x00000020u
#define PXT_ROT_MIN             0x01F4u
#define PXT_ROT_MIN_MASK        0x0000007Fu
#define PXT_ROT_MIN_LOW         1u
#define PXT_ROT_MIN_HIGH        64u
#define PXT_ROT_MIN_RESET       0x00000003u
#define PXT_ROT_LIMIT           0x01F8u
#define PXT_ROT_LIMIT_MASK      0x007FFFFFu
#define PXT_ROT_LIMIT_RESET     0x00040000u
#define PXT_ROT_RESIDUAL        0x01FCu
#define PXT_ROT_RESIDUAL_MASK   0x0000FFFFu
#define PXT_ROT_RESIDUAL_RESET  0x00000100u
#define PXT_ROT_COAST           0x0200u
#define PXT_ROT_COAST_MASK      0x0000000Fu
#define PXT_ROT_COAST_LOW       1u
#define PXT_ROT_COAST_RESET     0x00000003u

/* Rotating mode, read only: theta and omega after the last rotating-mode
   frame, binary angles; ROT_RATE is sign-extended from bit 23 */
#define PXT_ROT_ANGLE           0x0204u
#define PXT_ROT_ANGLE_MASK      0x00FFFFFFu
#define PXT_ROT_RATE            0x0208u
#define PXT_ROT_RATE_SIGN       (1u << 23)

/* Gate table, one word per site or track */
#define PXT_GATE_BASE           0x0400u
#define PXT_GATE(n)             (PXT_GATE_BASE + 4u * (n))
#define PXT_GATE_COUNT          64u

/* Level table of the state discriminator, read only: word w of track n */
#define PXT_TRACK_LEVEL_BASE    0x0800u
#define PXT_TRACK_LEVEL_END     0x0BFFu
#define PXT_TRACK_LEVEL(n, w)   (PXT_TRACK_LEVEL_BASE + 16u * (n) + 4u * (w))
#define PXT_TRACK_LEVEL_WORDS   4u
#define PXT_TRACK_LEVEL_DARK    0u
#define PXT_TRACK_LEVEL_BRIGHT  1u
#define PXT_TRACK_LEVEL_THRESHOLD 2u

/* Template table of the inactive set: species s, row r, column c, bits 15:0 */
#define PXT_TMPL_BASE           0x1000u
#define PXT_TMPL_END            0x1FFFu
#define PXT_TMPL_SIZE_MAX       9u
#define PXT_TMPL(s, r, c)       (PXT_TMPL_BASE + 0x400u * (s) + 0x40u * (r) + 4u * (c))

#endif
