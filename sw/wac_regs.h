#ifndef WAC_REGS_H
#define WAC_REGS_H

/* REGISTER OFFSETS */
#define WAC_REG_ID        0x000u
#define WAC_REG_CTRL      0x004u
#define WAC_REG_STATUS    0x008u
#define WAC_REG_TBL_SEL   0x00Cu
#define WAC_REG_TBL_ADDR  0x010u
#define WAC_REG_TBL_DATA  0x014u
#define WAC_REG_LINK_EN   0x018u
#define WAC_REG_DISK_Z0   0x020u
#define WAC_REG_DISK_Z(d) (WAC_REG_DISK_Z0 + 4u * (unsigned)(d))
#define WAC_REG_COUNT0    0x100u
#define WAC_REG_COUNT(n)  (WAC_REG_COUNT0 + 4u * (unsigned)(n))

#define WAC_ID_VALUE      0x57410108u
#define WAC_ID_CODE_MASK  0xFFFF0000u
#define WAC_ID_MAJOR_MASK 0x0000FF00u
#define WAC_ID_MAJOR_SHIFT 8u
#define WAC_ID_MINOR_MASK 0x000000F0u
#define WAC_ID_MINOR_SHIFT 4u
#define WAC_ID_PATCH_MASK 0x0000000Fu

/* CTRL */
#define WAC_CTRL_ENABLE   0x00000001u
#define WAC_CTRL_SWITCH   0x00000002u  /* write 1 to swap banks, reads 0 */

/* STATUS */
#define WAC_STATUS_ARMED           0x00000001u
#define WAC_STATUS_ACTIVE_BANK     0x00000002u
#define WAC_STATUS_SWITCH_PENDING  0x00000004u
#define WAC_STATUS_IN_FLIGHT_MASK  0x00000700u
#define WAC_STATUS_IN_FLIGHT_SHIFT 8u

/* LINK_EN AND DISK_Z */
/* Both are written only while CTRL.enable is clear and no event is in
   flight, otherwise the write responds with PSLVERR. */
#define WAC_LINK_DISK0             8u   /* links 8 to 12 are disks D0 to D4 */
#define WAC_LINK_DISK_LEFT         13u
#define WAC_LINK_DISK_RIGHT        14u
#define WAC_LINK_EN_MASK           0x0000007Fu
#define WAC_LINK_EN(link)          (1u << ((unsigned)(link) - WAC_LINK_DISK0))
#define WAC_DISK_Z_MASK            0x00000FFFu  /* |z| of the disk, mm */

/* TBL_SEL AND TBL_ADDR */
#define WAC_TBL_SEL_TABLE_MASK     0x0000000Fu
#define WAC_TBL_SEL_TABLE_SHIFT    0u
#define WAC_TBL_SEL_BANK           0x00000100u
#define WAC_TBL_SEL(table, bank)   (((unsigned)(table) & WAC_TBL_SEL_TABLE_MASK) | \
                                    ((bank) ? WAC_TBL_SEL_BANK : 0u))
#define WAC_TBL_ADDR_MASK          0x000007FFu

/* TABLE NUMBERS AND SIZES */
#define WAC_TBL_PARAM   0u
#define WAC_TBL_GEOM    1u
#define WAC_TBL_RPHI    2u
#define WAC_TBL_SEED    3u
#define WAC_TBL_RZ      4u
#define WAC_TBL_FIT     5u  /* RAM, no access to a bank in use */
#define WAC_TBL_AUX     6u
#define WAC_TBL_NBR     7u
#define WAC_TBL_DISK_GEOM  8u
#define WAC_TBL_DISK_NBR   9u
#define WAC_TBL_DISK_RPHI  10u
#define WAC_TBL_DISK_RZ    11u
#define WAC_TBL_DISK_RANGE 12u
#define WAC_TBL_FAMILY     13u
#define WAC_TBL_EGRID      14u
#define WAC_TBL_DISK_FIT   15u  /* words 128 to 383 in RAM, like table 5 */

#define WAC_PARAM_WORDS 48u
#define WAC_GEOM_WORDS  96u
#define WAC_RPHI_WORDS  192u
#define WAC_SEED_WORDS  96u
#define WAC_RZ_WORDS    192u
#define WAC_FIT_WORDS   1056u
#define WAC_AUX_WORDS   96u
#define WAC_NBR_WORDS   96u
#define WAC_DISK_GEOM_WORDS  80u
#define WAC_DISK_NBR_WORDS   80u
#define WAC_DISK_RPHI_WORDS  928u
#define WAC_DISK_RZ_WORDS    928u
#define WAC_DISK_RANGE_WORDS 160u
#define WAC_FAMILY_WORDS     128u
#define WAC_EGRID_WORDS      160u
#define WAC_DISK_FIT_WORDS   384u

#define WAC_NUM_BANKS   2u
#define WAC_NUM_LAYERS  6u
#define WAC_NUM_MODULES 8u
#define WAC_NUM_GRID    32u
#define WAC_NUM_PAIRS   3u
#define WAC_NUM_REGIONS 4u
#define WAC_NUM_FIT_MASKS 22u
#define WAC_NUM_DISKS   5u
#define WAC_NUM_BOUNDS  29u  /* boundaries r_0 to r_28 */
#define WAC_NUM_DISK_FAMILIES 5u

/* PARAMETER WORDS */
#define WAC_PAR_PAIR_ENABLE       0u
#define WAC_PAR_SEED_WIN(pair)    (1u + (unsigned)(pair))
#define WAC_PAR_WIN               4u
#define WAC_PAR_HIT_THRESH        5u
#define WAC_PAR_SHARED            6u
#define WAC_PAR_Z0_MIN            7u
#define WAC_PAR_Z0_MAX            8u
#define WAC_PAR_SECTOR            9u
#define WAC_PAR_HOME_LO           10u
#define WAC_PAR_HOME_HI           11u
#define WAC_PAR_TOL(layer)        (12u + (unsigned)(layer))
#define WAC_PAR_MAX_WIDTH(layer)  (18u + (unsigned)(layer))
#define WAC_PAR_PT_LIMIT(side, level) (24u + 4u * (unsigned)(side) + (unsigned)(level))
#define WAC_PAR_DISK_TOL(disk)    (32u + (unsigned)(disk))
#define WAC_PAR_DISK_MAX_WIDTH(disk) (37u + (unsigned)(disk))

/* PARAMETER FIELDS */
#define WAC_PAR_PAIR_P0              0x00000001u
#define WAC_PAR_PAIR_P1              0x00000002u
#define WAC_PAR_PAIR_P2              0x00000004u
#define WAC_PAR_SEED_WIN_MASK        0x0000FFFFu
#define WAC_PAR_WIN_MASK             0x0000007Fu
#define WAC_PAR_WIN_MAX              80u  /* larger values act as 80 */
#define WAC_PAR_NHIT_HIGH_MASK       0x00000007u
#define WAC_PAR_NHIT_HIGH_SHIFT      0u
#define WAC_PAR_NHIT_LOW_MASK        0x00000070u
#define WAC_PAR_NHIT_LOW_SHIFT       4u
#define WAC_PAR_PT_HALF_WIDTH_MASK   0x00001F00u
#define WAC_PAR_PT_HALF_WIDTH_SHIFT  8u
#define WAC_PAR_SHARED_MASK          0x00000007u
#define WAC_PAR_Z0_MASK              0x00000FFFu  /* signed mm */
#define WAC_PAR_PHI_MASK             0x0000FFFFu  /* sector width, home_lo, home_hi */
#define WAC_PAR_TOL_MASK             0x00000FFFu
#define WAC_PAR_MAX_WIDTH_MASK       0x00000FFFu
#define WAC_PAR_PT_LIMIT_MASK        0x0003FFFFu  /* |rho|, 2^-20 per metre */
#define WAC_PAR_DISK_TOL_MASK        0x00000FFFu
#define WAC_PAR_DISK_MAX_WIDTH_MASK  0x00000FFFu

/* GEOMETRY ENTRIES */
#define WAC_GEOM_ENTRY(layer, module) (WAC_NUM_MODULES * (unsigned)(layer) + (unsigned)(module))
#define WAC_GEOM_WORD0(layer, module) (2u * WAC_GEOM_ENTRY(layer, module))
#define WAC_GEOM_WORD1(layer, module) (2u * WAC_GEOM_ENTRY(layer, module) + 1u)

#define WAC_GEOM_PHI_ORIGIN_MASK   0x0000FFFFu  /* word 0 */
#define WAC_GEOM_PHI_ORIGIN_SHIFT  0u
#define WAC_GEOM_PITCH_MASK        0xFFFF0000u  /* word 0, 8 fraction bits */
#define WAC_GEOM_PITCH_SHIFT       16u
#define WAC_GEOM_ROW_OFFSET_MASK   0x000000FFu  /* word 1 */
#define WAC_GEOM_ROW_OFFSET_SHIFT  0u
#define WAC_GEOM_Z_ORIGIN_MASK     0x000FFF00u  /* word 1, signed mm */
#define WAC_GEOM_Z_ORIGIN_SHIFT    8u
#define WAC_GEOM_SEG_LEN_MASK      0x0FF00000u  /* word 1, mm */
#define WAC_GEOM_SEG_LEN_SHIFT     20u

/* LANE CONSTANTS */
#define WAC_RPHI_WORD(layer, grid) (WAC_NUM_GRID * (unsigned)(layer) + (unsigned)(grid))
#define WAC_SEED_WORD(pair, grid)  (WAC_NUM_GRID * (unsigned)(pair) + (unsigned)(grid))
#define WAC_RZ_WORD(layer, grid)   (WAC_NUM_GRID * (unsigned)(layer) + (unsigned)(grid))
#define WAC_CONST_MASK             0x0000FFFFu  /* signed 16 bits, phi units or mm */

/* NEIGHBOR PHI ORIGINS, TABLE 7 */
/* Side 0 is the left neighbor link, 1 the right one. Each word holds the
   phi origin that the neighbor sector loads for that module. */
#define WAC_NBR_WORD(side, layer, module) \
  (48u * (unsigned)(side) + 8u * (unsigned)(layer) + (unsigned)(module))
#define WAC_NBR_PHI_ORIGIN_MASK    0x0000FFFFu

/* DISK GEOMETRY, TABLE 8 */
/* One entry serves both ends of a disk. Word 0 holds the phi origin and
   pitch as in table 1. */
#define WAC_DISK_GEOM_ENTRY(disk, module) (WAC_NUM_MODULES * (unsigned)(disk) + (unsigned)(module))
#define WAC_DISK_GEOM_WORD0(disk, module) (2u * WAC_DISK_GEOM_ENTRY(disk, module))
#define WAC_DISK_GEOM_WORD1(disk, module) (2u * WAC_DISK_GEOM_ENTRY(disk, module) + 1u)
#define WAC_DISK_GEOM_ROW_OFFSET_MASK  0x000000FFu  /* word 1 */
#define WAC_DISK_GEOM_ROW_OFFSET_SHIFT 0u
#define WAC_DISK_GEOM_B_ORIGIN_MASK    0x00003F00u  /* word 1, boundary of r segment 0 */
#define WAC_DISK_GEOM_B_ORIGIN_SHIFT   8u

/* DISK NEIGHBOR PHI ORIGINS, TABLE 9 */
#define WAC_DISK_NBR_WORD(side, disk, module) \
  (40u * (unsigned)(side) + 8u * (unsigned)(disk) + (unsigned)(module))
#define WAC_DISK_NBR_PHI_ORIGIN_MASK 0x0000FFFFu

/* DISK AND E-GRID CONSTANTS, TABLES 10 TO 14 */
/* Tables 10, 11 and 14 hold WAC_CONST_MASK words. */
#define WAC_DISK_RPHI_WORD(bound, grid)  (WAC_NUM_GRID * (unsigned)(bound) + (unsigned)(grid))
#define WAC_DISK_RZ_WORD(bound, grid)    (WAC_NUM_GRID * (unsigned)(bound) + (unsigned)(grid))
#define WAC_DISK_RANGE_WORD(disk, grid)  (WAC_NUM_GRID * (unsigned)(disk) + (unsigned)(grid))
#define WAC_DISK_RANGE_LO_MASK     0x0000003Fu  /* lowest r segment */
#define WAC_DISK_RANGE_LO_SHIFT    0u
#define WAC_DISK_RANGE_HI_MASK     0x00003F00u  /* highest r segment */
#define WAC_DISK_RANGE_HI_SHIFT    8u
#define WAC_FAMILY_WORD(slot, grid) (WAC_NUM_GRID * ((unsigned)(slot) - 1u) + (unsigned)(grid))
#define WAC_FAMILY_MASK            0x00000FFFu  /* signed mm, slots 1 to 4 */
#define WAC_EGRID_WORD(layer, grid) (WAC_NUM_GRID * (unsigned)(layer) + (unsigned)(grid))

/* DISK-FAMILY FIT CONSTANTS, TABLE 15 */
/* Words 120 to 127 read zero. The reciprocal seeds follow the bank rule of
   a write for reads too, like table 5. */
#define WAC_DISK_FIT_WEIGHT(family, region, slot) \
  (24u * (unsigned)(family) + 6u * (unsigned)(region) + (unsigned)(slot))
#define WAC_DISK_FIT_RPHI_MASK     0x0000FFFFu  /* signed */
#define WAC_DISK_FIT_RPHI_SHIFT    0u
#define WAC_DISK_FIT_RZ_MASK       0xFFFF0000u  /* signed */
#define WAC_DISK_FIT_RZ_SHIFT      16u
#define WAC_DISK_FIT_RECIP(i)      (128u + (unsigned)(i))
#define WAC_DISK_FIT_RECIP_MASK    0x0003FFFFu  /* unsigned */

/* FIT CONSTANTS, TABLE 5 */
/* Entry 22 region + rank of the mask among the masks with at least four
   layers. A RAM word is stored when the sixth word of its half (j = 5 or
   11) is written, so each half must be written in order. */
#define WAC_FIT_ENTRY_WORDS        12u
#define WAC_FIT_ENTRY(region, rank) (WAC_NUM_FIT_MASKS * (unsigned)(region) + (unsigned)(rank))
#define WAC_FIT_WORD(entry, j)     (WAC_FIT_ENTRY_WORDS * (unsigned)(entry) + (unsigned)(j))
#define WAC_FIT_A(layer)           ((unsigned)(layer) / 2u)       /* phi0 */
#define WAC_FIT_B(layer)           (3u + (unsigned)(layer) / 2u)  /* rho */
#define WAC_FIT_C(layer)           (6u + (unsigned)(layer) / 2u)  /* z0 */
#define WAC_FIT_D(layer)           (9u + (unsigned)(layer) / 2u)  /* cot(theta) */
#define WAC_FIT_SHIFT(layer)       (16u * ((unsigned)(layer) & 1u))
#define WAC_FIT_COEF_MASK          0x0000FFFFu  /* signed 16 bits */

/* FIT AUXILIARY, TABLE 6 */
#define WAC_AUX_RHO(grid)              (0u + (unsigned)(grid))
#define WAC_AUX_COT(grid)              (32u + (unsigned)(grid))
#define WAC_AUX_LEVER(layer)           (64u + (unsigned)(layer))
#define WAC_AUX_WEIGHT(region, layer)  (70u + 6u * (unsigned)(region) + (unsigned)(layer))
#define WAC_AUX_SHIFT                  94u

#define WAC_AUX_GRID_MASK          0x0003FFFFu  /* signed, rho 2^-20 per m, cot 2^-16 */
#define WAC_AUX_RPHI_MASK          0x0000FFFFu  /* lever and weight words */
#define WAC_AUX_RPHI_SHIFT         0u
#define WAC_AUX_RZ_MASK            0xFFFF0000u
#define WAC_AUX_RZ_SHIFT           16u
#define WAC_AUX_SHIFT_RHO_MASK     0x0000001Fu
#define WAC_AUX_SHIFT_RHO_SHIFT    0u
#define WAC_AUX_SHIFT_PHI0_MASK    0x00001F00u
#define WAC_AUX_SHIFT_PHI0_SHIFT   8u
#define WAC_AUX_SHIFT_COT_MASK     0x001F0000u
#define WAC_AUX_SHIFT_COT_SHIFT    16u
#define WAC_AUX_SHIFT_Z0_MASK      0x1F000000u
#define WAC_AUX_SHIFT_Z0_SHIFT     24u

/* COUNTERS */
#define WAC_CNT_CLUSTER_TRUNC  0u
#define WAC_CNT_NBR_TRUNC      1u
#define WAC_CNT_LATE_WORD      2u
#define WAC_CNT_ORDER_ERR      3u
#define WAC_CNT_EARLY          4u
#define WAC_CNT_OVERRUN        5u
#define WAC_CNT_DISABLED_DROP  6u
#define WAC_CNT_NO_TLAST       7u
#define WAC_CNT_SEED_DROP      8u
#define WAC_CNT_SEED_WIDE      9u
#define WAC_CNT_THIRD_HIT      10u
#define WAC_CNT_HYP_DROP       11u
#define WAC_CNT_CAND_DROP      12u
#define WAC_CNT_XSEC_DROP      13u
#define WAC_CNT_RZ_DROP        14u
#define WAC_CNT_KEPT_DROP      15u
#define WAC_CNT_SEL_DROP       16u
#define WAC_CNT_LOST           17u
#define WAC_CNT_EVENTS         18u
#define WAC_CNT_RZ_HIT_DROP    19u
#define WAC_CNT_DUP_DROP       20u
#define WAC_CNT_SEL_BELOW      21u
#define WAC_CNT_SEED_NO_COT    22u
#define WAC_CNT_LATE_CAND      23u
#define WAC_CNT_DISK_TRUNC     24u
#define WAC_CNT_DISK_NBR_TRUNC 25u
#define WAC_CNT_MASKED_DROP    26u
#define WAC_NUM_COUNTERS       27u

/* HEADER FLAGS */
/* Bit numbers in the 128-bit header beat. */
#define WAC_HDR_TRUNC(layer)        (40u + (unsigned)(layer))
#define WAC_HDR_NBR_TRUNC           39u
#define WAC_HDR_LATE_WORD           38u
#define WAC_HDR_ORDER_ERR           37u
#define WAC_HDR_EARLY_PREV          36u
#define WAC_HDR_OVERRUN_PREV        35u
#define WAC_HDR_NO_TLAST            34u
#define WAC_HDR_SEED_CUT            33u
#define WAC_HDR_SEED_WIDE           32u
#define WAC_HDR_THIRD_HIT           31u
#define WAC_HDR_CAND_CUT            30u
#define WAC_HDR_HYP_DROP            29u
#define WAC_HDR_XSEC_DROP           28u
#define WAC_HDR_RZ_DROP             27u
#define WAC_HDR_KEPT_CUT            26u
#define WAC_HDR_SEL_CUT             25u
#define WAC_HDR_LATE_CAND           24u
#define WAC_HDR_DISK_TRUNC(disk)    (19u + (unsigned)(disk))
#define WAC_HDR_DISK_NBR_TRUNC      18u

#endif
