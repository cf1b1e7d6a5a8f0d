#include "gal_model.h"

#include <stdlib.h>
#include <string.h>

/* reliability sequence, TS 38.212 Table 5.3.1.2-1, least reliable first */
static const int16_t gal_reliability[1024] = {
    0, 1, 2, 4, 8, 16, 32, 3, 5, 64, 9, 6, 17, 10, 18, 128,
    12, 33, 65, 20, 256, 34, 24, 36, 7, 129, 66, 512, 11, 40, 68, 130,
    19, 13, 48, 14, 72, 257, 21, 132, 35, 258, 26, 513, 80, 37, 25, 22,
    136, 260, 264, 38, 514, 96, 67, 41, 144, 28, 69, 42, 516, 49, 74, 272,
    160, 520, 288, 528, 192, 544, 70, 44, 131, 81, 50, 73, 15, 320, 133, 52,
    23, 134, 384, 76, 137, 82, 56, 27, 97, 39, 259, 84, 138, 145, 261, 29,
    43, 98, 515, 88, 140, 30, 146, 71, 262, 265, 161, 576, 45, 100, 640, 51,
    148, 46, 75, 266, 273, 517, 104, 162, 53, 193, 152, 77, 164, 768, 268, 274,
    518, 54, 83, 57, 521, 112, 135, 78, 289, 194, 85, 276, 522, 58, 168, 139,
    99, 86, 60, 280, 89, 290, 529, 524, 196, 141, 101, 147, 176, 142, 530, 321,
    31, 200, 90, 545, 292, 322, 532, 263, 149, 102, 105, 304, 296, 163, 92, 47,
    267, 385, 546, 324, 208, 386, 150, 153, 165, 106, 55, 328, 536, 577, 548, 113,
    154, 79, 269, 108, 578, 224, 166, 519, 552, 195, 270, 641, 523, 275, 580, 291,
    59, 169, 560, 114, 277, 156, 87, 197, 116, 170, 61, 531, 525, 642, 281, 278,
    526, 177, 293, 388, 91, 584, 769, 198, 172, 120, 201, 336, 62, 282, 143, 103,
    178, 294, 93, 644, 202, 592, 323, 392, 297, 770, 107, 180, 151, 209, 284, 648,
    94, 204, 298, 400, 608, 352, 325, 533, 155, 210, 305, 547, 300, 109, 184, 534,
    537, 115, 167, 225, 326, 306, 772, 157, 656, 329, 110, 117, 212, 171, 776, 330,
    226, 549, 538, 387, 308, 216, 416, 271, 279, 158, 337, 550, 672, 118, 332, 579,
    540, 389, 173, 121, 553, 199, 784, 179, 228, 338, 312, 704, 390, 174, 554, 581,
    393, 283, 122, 448, 353, 561, 203, 63, 340, 394, 527, 582, 556, 181, 295, 285,
    232, 124, 205, 182, 643, 562, 286, 585, 299, 354, 211, 401, 185, 396, 344, 586,
    645, 593, 535, 240, 206, 95, 327, 564, 800, 402, 356, 307, 301, 417, 213, 568,
    832, 588, 186, 646, 404, 227, 896, 594, 418, 302, 649, 771, 360, 539, 111, 331,
    214, 309, 188, 449, 217, 408, 609, 596, 551, 650, 229, 159, 420, 310, 541, 773,
    610, 657, 333, 119, 600, 339, 218, 368, 652, 230, 391, 313, 450, 542, 334, 233,
    555, 774, 175, 123, 658, 612, 341, 777, 220, 314, 424, 395, 673, 583, 355, 287,
    183, 234, 125, 557, 660, 616, 342, 316, 241, 778, 563, 345, 452, 397, 403, 207,
    674, 558, 785, 432, 357, 187, 236, 664, 624, 587, 780, 705, 126, 242, 565, 398,
    346, 456, 358, 405, 303, 569, 244, 595, 189, 566, 676, 361, 706, 589, 215, 786,
    647, 348, 419, 406, 464, 680, 801, 362, 590, 409, 570, 788, 597, 572, 219, 311,
    708, 598, 601, 651, 421, 792, 802, 611, 602, 410, 231, 688, 653, 248, 369, 190,
    364, 654, 659, 335, 480, 315, 221, 370, 613, 422, 425, 451, 614, 543, 235, 412,
    343, 372, 775, 317, 222, 426, 453, 237, 559, 833, 804, 712, 834, 661, 808, 779,
    617, 604, 433, 720, 816, 836, 347, 897, 243, 662, 454, 318, 675, 618, 898, 781,
    376, 428, 665, 736, 567, 840, 625, 238, 359, 457, 399, 787, 591, 678, 434, 677,
    349, 245, 458, 666, 620, 363, 127, 191, 782, 407, 436, 626, 571, 465, 681, 246,
    707, 350, 599, 668, 790, 460, 249, 682, 573, 411, 803, 789, 709, 365, 440, 628,
    689, 374, 423, 466, 793, 250, 371, 481, 574, 413, 603, 366, 468, 655, 900, 805,
    615, 684, 710, 429, 794, 252, 373, 605, 848, 690, 713, 632, 482, 806, 427, 904,
    414, 223, 663, 692, 835, 619, 472, 455, 796, 809, 714, 721, 837, 716, 864, 810,
    606, 912, 722, 696, 377, 435, 817, 319, 621, 812, 484, 430, 838, 667, 488, 239,
    378, 459, 622, 627, 437, 380, 818, 461, 496, 669, 679, 724, 841, 629, 351, 467,
    438, 737, 251, 462, 442, 441, 469, 247, 683, 842, 738, 899, 670, 783, 849, 820,
    728, 928, 791, 367, 901, 630, 685, 844, 633, 711, 253, 691, 824, 902, 686, 740,
    850, 375, 444, 470, 483, 415, 485, 905, 795, 473, 634, 744, 852, 960, 865, 693,
    797, 906, 715, 807, 474, 636, 694, 254, 717, 575, 913, 798, 811, 379, 697, 431,
    607, 489, 866, 723, 486, 908, 718, 813, 476, 856, 839, 725, 698, 914, 752, 868,
    819, 814, 439, 929, 490, 623, 671, 739, 916, 463, 843, 381, 497, 930, 821, 726,
    961, 872, 492, 631, 729, 700, 443, 741, 845, 920, 382, 822, 851, 730, 498, 880,
    742, 445, 471, 635, 932, 687, 903, 825, 500, 846, 745, 826, 732, 446, 962, 936,
    475, 853, 867, 637, 907, 487, 695, 746, 828, 753, 854, 857, 504, 799, 255, 964,
    909, 719, 477, 915, 638, 748, 944, 869, 491, 699, 754, 858, 478, 968, 383, 910,
    815, 976, 870, 917, 727, 493, 873, 701, 931, 756, 860, 499, 731, 823, 922, 874,
    918, 502, 933, 743, 760, 881, 494, 702, 921, 501, 876, 847, 992, 447, 733, 827,
    934, 882, 937, 963, 747, 505, 855, 924, 734, 829, 965, 938, 884, 506, 749, 945,
    966, 755, 859, 940, 830, 911, 871, 639, 888, 479, 946, 750, 969, 508, 861, 757,
    970, 919, 875, 862, 758, 948, 977, 923, 972, 761, 877, 952, 495, 703, 935, 978,
    883, 762, 503, 925, 878, 735, 993, 885, 939, 994, 980, 926, 764, 941, 967, 886,
    831, 947, 507, 889, 984, 751, 942, 996, 971, 890, 509, 949, 973, 1000, 892, 950,
    863, 759, 1008, 510, 979, 953, 763, 974, 954, 879, 981, 982, 927, 995, 765, 956,
    887, 985, 997, 986, 943, 891, 998, 766, 511, 988, 1001, 951, 1002, 893, 975, 894,
    1009, 955, 1004, 1010, 957, 983, 958, 987, 1012, 999, 1016, 767, 989, 1003, 990, 1005,
    959, 1011, 1013, 895, 1006, 1014, 1017, 1018, 991, 1020, 1007, 1015, 1019, 1021, 1022, 1023};

/* sub-block interleaver pattern, TS 38.212 Table 5.4.1.1-1 */
static const uint8_t gal_subblock_pattern[32] = {
    0,  1,  2,  4,  3,  5,  6,  7,  8,  16, 9,  17, 10, 18, 11, 19,
    12, 20, 13, 21, 14, 22, 15, 23, 24, 25, 26, 28, 27, 29, 30, 31};

/* input bit interleaver pattern, TS 38.212 Table 5.3.1.1-1 */
static const uint8_t gal_interleave_max[GAL_K_MAX] = {
    0, 2, 4, 7, 9, 14, 19, 20, 24, 25, 26, 28, 31, 34, 42, 45,
    49, 50, 51, 53, 54, 56, 58, 59, 61, 62, 65, 66, 67, 69, 70, 71,
    72, 76, 77, 81, 82, 83, 87, 88, 89, 91, 93, 95, 98, 101, 104, 106,
    108, 110, 111, 113, 115, 118, 119, 120, 122, 123, 126, 127, 129, 132, 134, 138,
    139, 140, 1, 3, 5, 8, 10, 15, 21, 27, 29, 32, 35, 43, 46, 52,
    55, 57, 60, 63, 68, 73, 78, 84, 90, 92, 94, 96, 99, 102, 105, 107,
    109, 112, 114, 116, 121, 124, 128, 130, 133, 135, 141, 6, 11, 16, 22, 30,
    33, 36, 44, 47, 64, 74, 79, 85, 97, 100, 103, 117, 125, 131, 136, 142,
    12, 17, 23, 37, 48, 75, 80, 86, 137, 143, 13, 18, 38, 144, 39, 145,
    40, 146, 41, 147, 148, 149, 150, 151, 152, 153, 154, 155, 156, 157, 158, 159,
    160, 161, 162, 163};

#define GAL_CRC_POLY 0x1b2b117u
#define GAL_CRC6_POLY 0x61u
#define GAL_CRC11_POLY 0xe21u

static int ceil_log2(int value) {
  int power = 0;
  while ((1 << power) < value) power++;
  return power;
}

static int ctz(int value) {
  int count = 0;
  while (!(value & 1)) {
    value >>= 1;
    count++;
  }
  return count;
}

static int saturate_llr(int value) {
  if (value > GAL_LLR_MAX) return GAL_LLR_MAX;
  if (value < -GAL_LLR_MAX) return -GAL_LLR_MAX;
  return value;
}

static int saturate_pm(int value) {
  return value > GAL_PM_MAX ? GAL_PM_MAX : value;
}

static int llr_abs(int value) { return value < 0 ? -value : value; }

/* code construction */

/* mother code length up to 2^log_n_max and rate-matching mode of a code */
static void code_shape(int k, int e, int log_n_max, int *n_log2, int *mode) {
  int c, n1, n2, n;

  c = ceil_log2(e);
  if (8 * e <= 9 * (1 << (c - 1)) && 16 * k < 9 * e)
    n1 = c - 1;
  else
    n1 = c;
  n2 = ceil_log2(8 * k);
  n = n1 < n2 ? n1 : n2;
  if (n > log_n_max) n = log_n_max;
  if (n < GAL_LOG_N_MIN) n = GAL_LOG_N_MIN;
  if (n_log2) *n_log2 = n;
  if (mode) {
    if (e >= (1 << n))
      *mode = GAL_RM_REPETITION;
    else if (16 * k <= 7 * e)
      *mode = GAL_RM_PUNCTURING;
    else
      *mode = GAL_RM_SHORTENING;
  }
}

/* sub-block interleaver pattern and pre-frozen set of a code */
static void code_prefrozen(int n, int e, int mode, int16_t *subblock,
                           uint8_t *prefrozen) {
  int m, i, limit;

  for (m = 0; m < n; m++) {
    int block = (32 * m) / n;
    subblock[m] = (int16_t)(gal_subblock_pattern[block] * (n / 32) + m % (n / 32));
  }

  memset(prefrozen, 0, (size_t)n);
  if (mode == GAL_RM_PUNCTURING) {
    for (m = 0; m < n - e; m++) prefrozen[subblock[m]] = 1;
    if (4 * e >= 3 * n)
      limit = (3 * n - 2 * e + 3) / 4;
    else
      limit = (9 * n - 4 * e + 15) / 16;
    for (i = 0; i < limit && i < n; i++) prefrozen[i] = 1;
  } else if (mode == GAL_RM_SHORTENING) {
    for (m = e; m < n; m++) prefrozen[subblock[m]] = 1;
  }
}

/* bit selection of e coded bits from the sub-block interleaved codeword */
static void select_bits(int mode, int n, int e, const int16_t *subblock,
                        const uint8_t *x, uint8_t *out) {
  int i, m;

  for (i = 0; i < e; i++) {
    if (mode == GAL_RM_REPETITION)
      m = i % n;
    else if (mode == GAL_RM_PUNCTURING)
      m = i + n - e;
    else
      m = i;
    out[i] = x[subblock[m]];
  }
}

int gal_model_code_params(int a, int e, int *n_log2, int *mode) {
  int k = a + GAL_CRC_LEN;

  if (a < 1 || a > GAL_A_MAX || e < k || e > GAL_E_MAX) return -1;
  code_shape(k, e, GAL_LOG_N_MAX, n_log2, mode);
  return 0;
}

int gal_code_build(int a, int e, gal_code_t *code) {
  uint8_t prefrozen[GAL_N_MAX];
  int n_log2, mode, n, k, i, count;

  memset(code, 0, sizeof(*code));
  if (gal_model_code_params(a, e, &n_log2, &mode) != 0) return -1;
  n = 1 << n_log2;
  k = a + GAL_CRC_LEN;
  code->a = a;
  code->k = k;
  code->e = e;
  code->n_log2 = n_log2;
  code->n = n;
  code->mode = mode;

  code_prefrozen(n, e, mode, code->subblock, prefrozen);

  /* information set from the most reliable end */
  for (i = 0; i < n; i++) code->frozen[i] = 1;
  count = 0;
  for (i = 1023; i >= 0 && count < k; i--) {
    int index = gal_reliability[i];
    if (index >= n || prefrozen[index]) continue;
    code->frozen[index] = 0;
    count++;
  }
  if (count < k) return -1;

  count = 0;
  for (i = 0; i < n; i++) {
    code->info_rank[i] = -1;
    if (!code->frozen[i]) {
      code->info_pos[count] = (int16_t)i;
      code->info_rank[i] = (int16_t)count;
      count++;
    }
  }

  count = 0;
  for (i = 0; i < GAL_K_MAX; i++)
    if (gal_interleave_max[i] >= GAL_K_MAX - k)
      code->interleave[count++] =
          (int16_t)(gal_interleave_max[i] - (GAL_K_MAX - k));
  return 0;
}

/* CRC24C */

uint32_t gal_crc24c_column(int power) {
  uint32_t remainder = 1;
  int i;
  for (i = 0; i < power; i++) {
    remainder <<= 1;
    if (remainder & (1u << 24)) remainder ^= GAL_CRC_POLY;
  }
  return remainder;
}

uint32_t gal_crc_init_state(int a) {
  uint32_t state = 0;
  int j;
  for (j = 0; j < GAL_CRC_LEN; j++) state ^= gal_crc24c_column(a + 24 + j);
  return state;
}

void gal_crc_attach(const uint8_t *payload, int a, uint32_t rnti, uint8_t *c) {
  uint32_t state = gal_crc_init_state(a);
  int i, m;
  for (i = 0; i < a; i++) {
    c[i] = payload[i] & 1;
    if (c[i]) state ^= gal_crc24c_column(a + 23 - i);
  }
  state ^= rnti & 0xffffu;
  for (m = 0; m < GAL_CRC_LEN; m++) c[a + m] = (state >> (23 - m)) & 1;
}

/* polar transform x = u F^(x)n, its own inverse */
static void transform_bits(uint8_t *v, int size) {
  int half, block, i;
  for (half = 1; half < size; half <<= 1)
    for (block = 0; block < size; block += 2 * half)
      for (i = 0; i < half; i++) v[block + i] ^= v[block + i + half];
}

uint32_t gal_polar_transform(uint32_t v, int size) {
  int half, block, i;
  for (half = 1; half < size; half <<= 1)
    for (block = 0; block < size; block += 2 * half)
      for (i = 0; i < half; i++)
        v ^= ((v >> (block + i + half)) & 1u) << (block + i);
  return v;
}

int gal_encode(const gal_code_t *code, const uint8_t *payload, uint32_t rnti,
               uint8_t *coded) {
  uint8_t c[GAL_K_MAX];
  uint8_t x[GAL_N_MAX];
  int i, n = code->n;

  gal_crc_attach(payload, code->a, rnti, c);
  memset(x, 0, sizeof(x));
  for (i = 0; i < code->k; i++) x[code->info_pos[i]] = c[code->interleave[i]];
  transform_bits(x, n);
  select_bits(code->mode, n, code->e, code->subblock, x, coded);
  return 0;
}

/* rate recovery */

static void recover_root(int n, int e, int mode, const int16_t *subblock,
                         const int8_t *channel_llr, int16_t *root_llr) {
  int16_t y[GAL_TREE_N_MAX];
  int m, i;

  for (m = 0; m < n; m++) y[m] = 0;
  if (mode == GAL_RM_REPETITION) {
    for (i = 0; i < e; i++) {
      int value = channel_llr[i];
      if (i < n)
        y[i] = (int16_t)value;
      else
        y[i % n] = (int16_t)saturate_llr(y[i % n] + value);
    }
  } else if (mode == GAL_RM_PUNCTURING) {
    for (i = 0; i < e; i++) y[i + n - e] = channel_llr[i];
  } else {
    for (i = 0; i < e; i++) y[i] = channel_llr[i];
    for (m = e; m < n; m++) y[m] = GAL_LLR_MAX;
  }
  for (m = 0; m < n; m++) root_llr[subblock[m]] = y[m];
}

void gal_rate_recover(const gal_code_t *code, const int8_t *channel_llr,
                      int16_t *root_llr) {
  recover_root(code->n, code->e, code->mode, code->subblock, channel_llr,
               root_llr);
}

/* node classes and schedule */

int gal_node_class_match(int node_class, int level, uint32_t info_mask) {
  int size = 1 << level;
  uint32_t full;

  if (size > GAL_NODE_MAX) return node_class == GAL_NODE_RATE0 && info_mask == 0;
  full = size == 32 ? 0xffffffffu : ((1u << size) - 1);
  switch (node_class) {
    case GAL_NODE_RATE0:
      return info_mask == 0;
    case GAL_NODE_RATE1:
      return info_mask == full;
    case GAL_NODE_REP:
      return size >= 2 && info_mask == (1u << (size - 1));
    case GAL_NODE_SPC:
      return size >= 4 && info_mask == (full & ~1u);
    case GAL_NODE_TYPE1:
      return size >= 4 && info_mask == (3u << (size - 2));
    case GAL_NODE_TYPE2:
      return size >= 8 && info_mask == (7u << (size - 3));
    case GAL_NODE_TYPE3:
      return size >= 8 && info_mask == (full & ~3u);
    case GAL_NODE_TYPE4:
      return size >= 8 && info_mask == (full & ~7u);
    case GAL_NODE_TYPE5:
      return size >= 8 &&
             info_mask == ((1u << (size - 5)) | (7u << (size - 3)));
    default:
      return 0;
  }
}

typedef struct {
  const uint8_t *frozen;
  const uint8_t *parity;
  uint32_t class_mask;
  gal_node_rec_t *records;
  int max;
  int count;
} schedule_ctx_t;

static void schedule_visit(schedule_ctx_t *ctx, int level, int index) {
  int size = 1 << level, base = index << level, k, node_class;
  int all_frozen = 1, has_parity = 0;
  uint32_t info_mask = 0;

  for (k = 0; k < size; k++) {
    if (!ctx->frozen[base + k]) all_frozen = 0;
    if (k < 32 && !ctx->frozen[base + k]) info_mask |= 1u << k;
    if (ctx->parity && ctx->parity[base + k]) has_parity = 1;
  }

  /* a parity-check position is only ever a leaf of its own */
  node_class = -1;
  if (level == 0 && has_parity) {
    node_class = GAL_NODE_PCHECK;
  } else if (level == 0) {
    node_class = all_frozen ? GAL_NODE_RATE0 : GAL_NODE_RATE1;
  } else if (has_parity) {
    node_class = -1;
  } else if (all_frozen) {
    if (ctx->class_mask & (1u << GAL_NODE_RATE0)) node_class = GAL_NODE_RATE0;
  } else if (size <= GAL_NODE_MAX) {
    int c;
    for (c = GAL_NODE_RATE1; c < GAL_NODE_CLASSES; c++)
      if ((ctx->class_mask & (1u << c)) &&
          gal_node_class_match(c, level, info_mask))
        node_class = c;
  }

  if (node_class >= 0) {
    if (ctx->count < ctx->max) {
      ctx->records[ctx->count].level = level;
      ctx->records[ctx->count].index = index;
      ctx->records[ctx->count].node_class = node_class;
    }
    ctx->count++;
    return;
  }
  schedule_visit(ctx, level - 1, 2 * index);
  schedule_visit(ctx, level - 1, 2 * index + 1);
}

int gal_schedule_build_pc(const uint8_t *frozen, const uint8_t *parity,
                          int n_log2, uint32_t class_mask,
                          gal_node_rec_t *records, int max) {
  schedule_ctx_t ctx;
  ctx.frozen = frozen;
  ctx.parity = parity;
  ctx.class_mask = class_mask;
  ctx.records = records;
  ctx.max = max;
  ctx.count = 0;
  schedule_visit(&ctx, n_log2, 0);
  return ctx.count;
}

int gal_schedule_build(const uint8_t *frozen, int n_log2, uint32_t class_mask,
                       gal_node_rec_t *records, int max) {
  return gal_schedule_build_pc(frozen, NULL, n_log2, class_mask, records, max);
}

static int parity_lanes(int node_class) {
  switch (node_class) {
    case GAL_NODE_SPC:
      return 1;
    case GAL_NODE_TYPE3:
      return 2;
    case GAL_NODE_TYPE4:
      return 4;
    default:
      return 0;
  }
}

int gal_node_steps(int node_class, int level, int list_size) {
  int size = 1 << level, limit, lanes = parity_lanes(node_class);
  if (node_class == GAL_NODE_RATE1)
    limit = size;
  else if (lanes)
    limit = size / lanes - 1;
  else
    return 1;
  if (list_size - 1 < limit) limit = list_size - 1;
  if (limit < 1) limit = 1;
  return lanes ? lanes * limit : limit;
}

static int descent_cycles(int level, int index, int n_log2, int first) {
  int base = index << level, top, l, cycles = 0;
  top = first ? n_log2 : ctz(base) + 1;
  for (l = top - 1; l >= level; l--)
    cycles += ((1 << l) + GAL_FG_WIDTH - 1) / GAL_FG_WIDTH;
  return top > level ? cycles + 1 : 0;
}

int gal_schedule_cycles(const gal_node_rec_t *records, int count, int n_log2,
                        int list_size, int *steps) {
  int i, cycles = 0, total_steps = 0;
  for (i = 0; i < count; i++) {
    int node_steps =
        gal_node_steps(records[i].node_class, records[i].level, list_size);
    cycles += descent_cycles(records[i].level, records[i].index, n_log2,
                             i == 0);
    cycles += GAL_CYCLES_PER_STEP * node_steps;
    total_steps += node_steps;
  }
  if (steps) *steps = total_steps;
  return cycles;
}

/* list decoder state */

typedef struct {
  int pm;
  int flag;
  uint32_t reliability;
  uint32_t crc_state;
  uint32_t rnti_mask;
  uint32_t x;
  uint32_t hard;
  int parity_q;
  uint32_t pc_register; /* y0 to y4 in bits 0 to 4 */
  int crc_miss;
  uint8_t order[GAL_NODE_MAX];
  uint8_t lane_min[4];
  int16_t alpha[GAL_TREE_N_MAX];
  uint8_t beta[GAL_TREE_LOG_N_MAX + 1][GAL_TREE_N_MAX];
  uint8_t u[GAL_TREE_N_MAX];
} path_t;

typedef struct {
  int metric;
  int index;
  uint32_t x;
} cand_t;

#define POOL_SIZE (2 * GAL_LIST_MAX)

typedef struct {
  int n_log2;
  int n;
  int list_size;
  const uint8_t *frozen;
  const uint8_t *parity;
  const int16_t *root;

  int crc_on;
  int uplink;
  int crc_len;
  int filler;
  int a;
  const int16_t *info_rank;
  const int16_t *interleave;
  int rnti_count;
  uint32_t rnti[GAL_RNTI_MAX];
  uint32_t column[GAL_TREE_N_MAX];

  uint32_t abandon_threshold;

  path_t pool[POOL_SIZE];
  int slot_buffer[GAL_LIST_MAX];
  int slot_valid[GAL_LIST_MAX];
  int acc;

  FILE *trace;
  int node_number;
  int list_steps;
} decoder_t;

static path_t *slot_path(decoder_t *dec, int slot) {
  return &dec->pool[dec->slot_buffer[slot]];
}

static const int16_t *node_llr(decoder_t *dec, path_t *path, int level) {
  return level == dec->n_log2 ? dec->root : path->alpha + (1 << level);
}

static void descend(decoder_t *dec, path_t *path, int level, int index,
                    int first) {
  int base = index << level, top, l, k;
  top = first ? dec->n_log2 : ctz(base) + 1;
  for (l = top - 1; l >= level; l--) {
    const int16_t *parent = node_llr(dec, path, l + 1);
    int16_t *child = path->alpha + (1 << l);
    int half = 1 << l;
    if ((base >> l) & 1) {
      const uint8_t *left = &path->beta[l][base - half];
      for (k = 0; k < half; k++) {
        int a = parent[k], b = parent[k + half];
        child[k] = (int16_t)saturate_llr(left[k] ? b - a : b + a);
      }
    } else {
      for (k = 0; k < half; k++) {
        int a = parent[k], b = parent[k + half], magnitude;
        if (a == 0 || b == 0) {
          child[k] = 0;
          continue;
        }
        magnitude = llr_abs(a) < llr_abs(b) ? llr_abs(a) : llr_abs(b);
        child[k] = (int16_t)(((a < 0) != (b < 0)) ? -magnitude : magnitude);
      }
    }
  }
}

static int rank_less(int metric_a, int key_a, int metric_b, int key_b) {
  return metric_a < metric_b || (metric_a == metric_b && key_a < key_b);
}

/* repetition family: short code length and information indices */
static int rep_family(int node_class, int *info, int *info_count) {
  switch (node_class) {
    case GAL_NODE_REP:
      info[0] = 0;
      *info_count = 1;
      return 1;
    case GAL_NODE_TYPE1:
      info[0] = 0;
      info[1] = 1;
      *info_count = 2;
      return 2;
    case GAL_NODE_TYPE2:
      info[0] = 1;
      info[1] = 2;
      info[2] = 3;
      *info_count = 3;
      return 4;
    case GAL_NODE_TYPE5:
      info[0] = 3;
      info[1] = 5;
      info[2] = 6;
      info[3] = 7;
      *info_count = 4;
      return 8;
    default:
      return 0;
  }
}

static uint32_t repeat_pattern(uint32_t v, int period, int size) {
  uint32_t x = 0;
  int k;
  for (k = 0; k < size; k++) x |= ((v >> (k % period)) & 1u) << k;
  return x;
}

/* working state of a path on entering a node of up to 32 bits */
static void node_begin(path_t *path, int node_class, const int16_t *y,
                       int size) {
  int k, i, count, lanes = parity_lanes(node_class);
  uint32_t hard = 0;

  for (k = 0; k < size; k++)
    if (y[k] < 0) hard |= 1u << k;
  path->hard = hard;
  path->x = hard;

  if (node_class == GAL_NODE_RATE1) {
    for (k = 0; k < size; k++) path->order[k] = (uint8_t)k;
    for (i = 1; i < size; i++) {
      uint8_t key = path->order[i];
      int j = i - 1;
      while (j >= 0 && llr_abs(y[path->order[j]]) > llr_abs(y[key])) {
        path->order[j + 1] = path->order[j];
        j--;
      }
      path->order[j + 1] = key;
    }
  } else if (lanes) {
    int parity[4] = {0, 0, 0, 0};
    int cost[2] = {0, 0}, r, lane_size = size / lanes;
    for (r = 0; r < lanes; r++) path->lane_min[r] = (uint8_t)r;
    for (k = 0; k < size; k++) {
      r = k % lanes;
      parity[r] ^= (hard >> k) & 1;
      if (llr_abs(y[k]) < llr_abs(y[path->lane_min[r]]))
        path->lane_min[r] = (uint8_t)k;
    }

    /* one flip list per lane, lane after lane */
    for (r = 0; r < lanes; r++) {
      uint8_t *list = &path->order[r * (lane_size - 1)];
      count = 0;
      for (k = r; k < size; k += lanes)
        if (k != path->lane_min[r]) list[count++] = (uint8_t)k;
      for (i = 1; i < count; i++) {
        uint8_t key = list[i];
        int j = i - 1;
        while (j >= 0 && llr_abs(y[list[j]]) > llr_abs(y[key])) {
          list[j + 1] = list[j];
          j--;
        }
        list[j + 1] = key;
      }
    }
    for (r = 0; r < lanes; r++) {
      cost[0] += parity[r] ? llr_abs(y[path->lane_min[r]]) : 0;
      cost[1] += parity[r] ? 0 : llr_abs(y[path->lane_min[r]]);
    }
    path->parity_q = node_class == GAL_NODE_TYPE4 && cost[1] < cost[0];
  }
}

static uint32_t wagner(const path_t *path, int lanes, int size, int q,
                       const int16_t *y, int *cost) {
  uint32_t x = path->hard;
  int r, k;
  *cost = 0;
  for (r = 0; r < lanes; r++) {
    int parity = 0;
    for (k = r; k < size; k += lanes) parity ^= (path->hard >> k) & 1;
    if (parity != q) {
      x ^= 1u << path->lane_min[r];
      *cost += llr_abs(y[path->lane_min[r]]);
    }
  }
  return x;
}

/* the pair flip of step t: lane t / T, entry t mod T of its flip list */
static uint32_t pair_flip(const path_t *path, int lanes, int size,
                          int lane_steps, uint32_t x, int step,
                          const int16_t *y, int *increment) {
  int lane = step / lane_steps, entry = step % lane_steps;
  int p = path->order[lane * (size / lanes - 1) + entry];
  int m = path->lane_min[lane];
  int agrees = ((x >> m) & 1) == ((path->hard >> m) & 1);
  *increment = llr_abs(y[p]) + (agrees ? llr_abs(y[m]) : -llr_abs(y[m]));
  return x ^ (1u << p) ^ (1u << m);
}

static uint32_t pc_rotate(uint32_t reg) {
  return (reg >> 1) | ((reg & 1u) << 4);
}

/* candidates of one path in one step; returns their count */
static int node_candidates(const path_t *path, int node_class, int level,
                           const int16_t *y, int step, int list_size,
                           uint32_t *x, int *increment) {
  int size = 1 << level, count = 0, k;
  int lanes = parity_lanes(node_class);
  int info[8], info_count, period;

  if (node_class == GAL_NODE_PCHECK) {
    int bit = (int)(pc_rotate(path->pc_register) & 1);
    x[0] = (uint32_t)bit;
    increment[0] = bit != (y[0] < 0) ? llr_abs(y[0]) : 0;
    return 1;
  }

  if (node_class == GAL_NODE_RATE0) {
    int sum = 0;
    for (k = 0; k < size; k++)
      if (y[k] < 0) sum += -y[k];
    x[0] = 0;
    increment[0] = sum;
    return 1;
  }

  if (node_class == GAL_NODE_RATE1) {
    int p = path->order[step];
    x[count] = path->x;
    increment[count++] = 0;
    if (list_size > 1) {
      x[count] = path->x ^ (1u << p);
      increment[count++] = llr_abs(y[p]);
    }
    return count;
  }

  period = rep_family(node_class, info, &info_count);
  if (period) {
    int zero[8], one[8], r, label, labels = 1 << info_count;
    uint32_t best_x[GAL_CAND_PER_PATH];
    int best_metric[GAL_CAND_PER_PATH], best_label[GAL_CAND_PER_PATH];
    int keep = list_size > 1 ? GAL_CAND_PER_PATH : 1;
    if (keep > labels) keep = labels;
    for (r = 0; r < period; r++) zero[r] = one[r] = 0;
    for (k = 0; k < size; k++) {
      if (y[k] < 0) zero[k % period] += -y[k];
      if (y[k] > 0) one[k % period] += y[k];
    }
    for (label = 0; label < labels; label++) {
      uint32_t w = 0, v;
      int metric = 0, i, slot;
      for (i = 0; i < info_count; i++)
        if ((label >> (info_count - 1 - i)) & 1) w |= 1u << info[i];
      v = gal_polar_transform(w, period);
      for (r = 0; r < period; r++) metric += ((v >> r) & 1) ? one[r] : zero[r];
      slot = count < keep ? count++ : keep;
      while (slot > 0 && rank_less(metric, label, best_metric[slot - 1],
                                   best_label[slot - 1])) {
        if (slot < keep) {
          best_metric[slot] = best_metric[slot - 1];
          best_label[slot] = best_label[slot - 1];
          best_x[slot] = best_x[slot - 1];
        }
        slot--;
      }
      if (slot < keep) {
        best_metric[slot] = metric;
        best_label[slot] = label;
        best_x[slot] = repeat_pattern(v, period, size);
      }
    }
    for (k = 0; k < count; k++) {
      x[k] = best_x[k];
      increment[k] = best_metric[k];
    }
    return count;
  }

  if (lanes) {
    int lane_steps = gal_node_steps(node_class, level, list_size) / lanes;
    if (step == 0) {
      int cost, flip, q = path->parity_q, variant;
      int variants = node_class == GAL_NODE_TYPE4 ? 2 : 1;
      for (variant = 0; variant < variants; variant++) {
        uint32_t w = wagner(path, lanes, size, variant ? !q : q, y, &cost);
        x[count] = w;
        increment[count++] = cost;
        if (list_size > 1) {
          x[count] = pair_flip(path, lanes, size, lane_steps, w, 0, y, &flip);
          increment[count++] = cost + flip;
        }
        if (list_size == 1) break;
      }
    } else {
      int flip;
      x[count] = path->x;
      increment[count++] = 0;
      if (list_size > 1) {
        x[count] =
            pair_flip(path, lanes, size, lane_steps, path->x, step, y, &flip);
        increment[count++] = flip;
      }
    }
    return count;
  }
  return 0;
}

/* selection of the L best, survivors in candidate order */
static int select_survivors(cand_t *cands, int count, int list_size,
                            cand_t *survivors) {
  int i, j, keep;
  for (i = 1; i < count; i++) {
    cand_t key = cands[i];
    j = i - 1;
    while (j >= 0 && rank_less(key.metric, key.index, cands[j].metric,
                               cands[j].index)) {
      cands[j + 1] = cands[j];
      j--;
    }
    cands[j + 1] = key;
  }
  keep = count < list_size ? count : list_size;
  for (i = 0; i < keep; i++) survivors[i] = cands[i];
  for (i = 1; i < keep; i++) {
    cand_t key = survivors[i];
    j = i - 1;
    while (j >= 0 && survivors[j].index > key.index) {
      survivors[j + 1] = survivors[j];
      j--;
    }
    survivors[j + 1] = key;
  }
  return keep;
}

static void apply_survivors(decoder_t *dec, const cand_t *survivors,
                            int count) {
  int claimed[GAL_LIST_MAX], used[POOL_SIZE], buffer[GAL_LIST_MAX];
  int i, minimum;

  memset(claimed, 0, sizeof(claimed));
  memset(used, 0, sizeof(used));
  for (i = 0; i < count; i++) {
    int parent = survivors[i].index / GAL_CAND_PER_PATH;
    if (!claimed[parent]) {
      claimed[parent] = 1;
      buffer[i] = dec->slot_buffer[parent];
      used[buffer[i]] = 1;
    } else {
      buffer[i] = -1;
    }
  }
  for (i = 0; i < count; i++) {
    int parent = survivors[i].index / GAL_CAND_PER_PATH, free_buffer = 0;
    if (buffer[i] >= 0) continue;
    while (used[free_buffer]) free_buffer++;
    used[free_buffer] = 1;
    memcpy(&dec->pool[free_buffer], &dec->pool[dec->slot_buffer[parent]],
           sizeof(path_t));
    buffer[i] = free_buffer;
  }

  minimum = GAL_PM_MAX;
  for (i = 0; i < GAL_LIST_MAX; i++) {
    dec->slot_valid[i] = i < count;
    if (i < count) {
      path_t *path = &dec->pool[buffer[i]];
      dec->slot_buffer[i] = buffer[i];
      path->pm = survivors[i].metric;
      path->x = survivors[i].x;
      if (path->pm < minimum) minimum = path->pm;
    }
  }
  for (i = 0; i < count; i++) slot_path(dec, i)->pm -= minimum;
  dec->acc += minimum;
  if (dec->acc > GAL_ACC_MAX) dec->acc = GAL_ACC_MAX;
}

static void crc_apply(decoder_t *dec, path_t *path, int position) {
  int rank = dec->info_rank[position], i, bit = path->u[position];
  if (rank < 0) return;
  i = dec->interleave[rank];
  if (i < dec->a) {
    if (bit) path->crc_state ^= dec->column[i];
    if (bit && i == 0 && dec->filler) path->crc_miss = 1;
  } else if (dec->uplink) {
    int m = i - dec->a;
    if (bit != (int)((path->crc_state >> (dec->crc_len - 1 - m)) & 1))
      path->crc_miss = 1;
    if (m == dec->crc_len - 1 && path->crc_miss) path->flag = 1;
  } else {
    int m = i - dec->a;
    if (m < 8) {
      if (bit != (int)((path->crc_state >> (23 - m)) & 1)) path->flag = 1;
    } else if (path->rnti_mask) {
      int r;
      for (r = 0; r < dec->rnti_count; r++) {
        uint32_t expect = ((path->crc_state ^ dec->rnti[r]) >> (23 - m)) & 1;
        if (bit != (int)expect) path->rnti_mask &= ~(1u << r);
      }
      if (!path->rnti_mask) path->flag = 1;
    }
  }
}

static void node_finish(decoder_t *dec, path_t *path, int level, int index) {
  int size = 1 << level, base = index << level, k, l;
  uint32_t u = 0;

  for (k = 0; k < size; k++)
    path->beta[level][base + k] = size <= 32 ? (path->x >> k) & 1 : 0;
  if (size <= 32) u = gal_polar_transform(path->x, size);
  for (k = 0; k < size; k++) {
    path->u[base + k] = size <= 32 ? (u >> k) & 1 : 0;
    if (path->u[base + k] && dec->frozen[base + k]) {
      fprintf(stderr, "gal_model: frozen bit %d decided as 1\n", base + k);
      abort();
    }
  }

  l = level;
  while (l < dec->n_log2 && ((base >> l) & 1)) {
    int half = 1 << l, start = base - half;
    for (k = 0; k < half; k++) {
      uint8_t left = path->beta[l][start + k];
      uint8_t right = path->beta[l][start + half + k];
      path->beta[l + 1][start + k] = left ^ right;
      path->beta[l + 1][start + half + k] = right;
    }
    base = start;
    l++;
  }

  if (dec->parity)
    for (k = 0; k < size; k++) {
      int position = (index << level) + k;
      path->pc_register = pc_rotate(path->pc_register);
      if (!dec->frozen[position] && !dec->parity[position])
        path->pc_register ^= path->u[position];
    }

  if (dec->crc_on)
    for (k = 0; k < size; k++) crc_apply(dec, path, (index << level) + k);
}

static void trace_step(decoder_t *dec, const gal_node_rec_t *node, int step,
                       const cand_t *survivors, int count) {
  int i;
  if (!dec->trace) return;
  fprintf(dec->trace, "node %d class %d level %d index %d step %d acc %d surv",
          dec->node_number, node->node_class, node->level, node->index, step,
          dec->acc);
  for (i = 0; i < count; i++)
    fprintf(dec->trace, " %d:%d:%d:%d", i, slot_path(dec, i)->pm,
            survivors[i].index, slot_path(dec, i)->flag);
  fputc('\n', dec->trace);
}

/* magnitude sum of the node LLRs, weighted by the node's frozen share */
static uint32_t node_reliability(int node_class, int level, const int16_t *y) {
  int size = 1 << level, frozen, k;
  uint32_t sum = 0;

  for (k = 0; k < size; k++) sum += (uint32_t)llr_abs(y[k]);
  switch (node_class) {
    case GAL_NODE_RATE0:
    case GAL_NODE_PCHECK:
      return sum;
    case GAL_NODE_RATE1:
      frozen = 0;
      break;
    case GAL_NODE_REP:
      frozen = size - 1;
      break;
    case GAL_NODE_TYPE1:
      frozen = size - 2;
      break;
    case GAL_NODE_TYPE2:
      frozen = size - 3;
      break;
    case GAL_NODE_TYPE5:
      frozen = size - 4;
      break;
    case GAL_NODE_SPC:
      frozen = 1;
      break;
    case GAL_NODE_TYPE3:
      frozen = 2;
      break;
    default:
      frozen = 3;
      break;
  }
  return ((uint32_t)frozen * sum) >> level;
}

static void decode_node(decoder_t *dec, const gal_node_rec_t *node, int first) {
  int steps = gal_node_steps(node->node_class, node->level, dec->list_size);
  int size = 1 << node->level, s, step;
  cand_t cands[GAL_LIST_MAX * GAL_CAND_PER_PATH], survivors[GAL_LIST_MAX];
  int survivor_count = 0;

  for (s = 0; s < GAL_LIST_MAX; s++) {
    path_t *path;
    if (!dec->slot_valid[s]) continue;
    path = slot_path(dec, s);
    descend(dec, path, node->level, node->index, first);
    if (size <= 32)
      node_begin(path, node->node_class, node_llr(dec, path, node->level),
                 size);
    path->reliability += node_reliability(
        node->node_class, node->level, node_llr(dec, path, node->level));
  }

  for (step = 0; step < steps; step++) {
    int count = 0;
    for (s = 0; s < GAL_LIST_MAX; s++) {
      uint32_t x[GAL_CAND_PER_PATH];
      int increment[GAL_CAND_PER_PATH], j, produced;
      path_t *path;
      if (!dec->slot_valid[s]) continue;
      path = slot_path(dec, s);
      produced = node_candidates(path, node->node_class, node->level,
                                 node_llr(dec, path, node->level), step,
                                 dec->list_size, x, increment);
      for (j = 0; j < produced; j++) {
        cands[count].metric = saturate_pm(path->pm + increment[j]);
        cands[count].index = GAL_CAND_PER_PATH * s + j;
        cands[count].x = x[j];
        count++;
      }
    }
    survivor_count = select_survivors(cands, count, dec->list_size, survivors);
    apply_survivors(dec, survivors, survivor_count);
    dec->list_steps++;
    if (step + 1 < steps) trace_step(dec, node, step, survivors, survivor_count);
  }

  for (s = 0; s < GAL_LIST_MAX; s++)
    if (dec->slot_valid[s])
      node_finish(dec, slot_path(dec, s), node->level, node->index);
  trace_step(dec, node, steps - 1, survivors, survivor_count);
}

static int all_flagged(decoder_t *dec) {
  int s;
  for (s = 0; s < GAL_LIST_MAX; s++)
    if (dec->slot_valid[s] && !slot_path(dec, s)->flag) return 0;
  return 1;
}

/* best unflagged path against the reliability of its decisions */
static int abandon(decoder_t *dec, int decided) {
  uint64_t metric, bound;
  path_t *best = NULL;
  int s;
  if (!dec->abandon_threshold) return 0;
  for (s = 0; s < GAL_LIST_MAX; s++) {
    path_t *path;
    if (!dec->slot_valid[s]) continue;
    path = slot_path(dec, s);
    if (!path->flag && (!best || path->pm < best->pm)) best = path;
  }
  if (!best) return 0;
  metric = (uint64_t)(best->pm + dec->acc) * (uint64_t)decided
           << GAL_ABANDON_FRAC_BITS;
  bound = (uint64_t)dec->abandon_threshold * best->reliability << dec->n_log2;
  return metric > bound;
}

static decoder_t *decoder_new(int n_log2, const uint8_t *frozen,
                              const int16_t *root, int list_size) {
  decoder_t *dec = (decoder_t *)calloc(1, sizeof(decoder_t));
  int s;
  if (!dec) {
    fprintf(stderr, "gal_model: out of memory\n");
    abort();
  }
  dec->n_log2 = n_log2;
  dec->n = 1 << n_log2;
  dec->list_size = list_size;
  dec->frozen = frozen;
  dec->root = root;
  for (s = 0; s < GAL_LIST_MAX; s++) {
    dec->slot_buffer[s] = s;
    dec->slot_valid[s] = s == 0;
  }
  return dec;
}

/* runs the schedule; returns 0 when it ran to the end, else the early end */
static int decoder_run(decoder_t *dec, const gal_node_rec_t *records,
                       int count, int *nodes, int *decided) {
  int i;
  *nodes = 0;
  *decided = 0;
  for (i = 0; i < count; i++) {
    dec->node_number = i;
    decode_node(dec, &records[i], i == 0);
    (*nodes)++;
    *decided = (records[i].index + 1) << records[i].level;
    if (dec->crc_on && all_flagged(dec)) return 1;
    if (dec->crc_on && abandon(dec, *decided)) return 2;
  }
  return 0;
}

uint32_t gal_abandon_theta(uint32_t threshold, int mode) {
  uint32_t punctured = threshold >> 16;
  if (mode != GAL_RM_REPETITION && punctured) return punctured;
  return threshold & 0xffffu;
}

static int valid_list_size(int list_size) {
  return list_size == 1 || list_size == 2 || list_size == 4 || list_size == 8;
}

int gal_decode(const gal_job_t *job, const int8_t *channel_llr,
               gal_result_t *result) {
  gal_code_t code;
  int16_t root[GAL_N_MAX];
  gal_node_rec_t records[GAL_N_MAX];
  decoder_t *dec;
  int count, i, s, winner = -1, end, opened = 0;
  FILE *trace = job->trace;

  memset(result, 0, sizeof(*result));
  result->status = -1;
  result->rnti_index = -1;
  result->abs_metric = -1;
  if (!valid_list_size(job->list_size) || job->rnti_count < 1 ||
      job->rnti_count > GAL_RNTI_MAX)
    return -1;
  if (gal_code_build(job->a, job->e, &code) != 0) return -1;

  gal_rate_recover(&code, channel_llr, root);
  count = gal_schedule_build(code.frozen, code.n_log2, job->class_mask,
                             records, GAL_N_MAX);
  result->node_count = count;
  result->n = code.n;
  result->full_cycles =
      gal_schedule_cycles(records, count, code.n_log2, job->list_size, NULL);

  if (!trace) {
    const char *name = getenv("GAL_MODEL_TRACE");
    if (name && *name) {
      trace = fopen(name, "a");
      opened = trace != NULL;
    }
  }

  dec = decoder_new(code.n_log2, code.frozen, root, job->list_size);
  dec->crc_on = 1;
  dec->a = code.a;
  dec->info_rank = code.info_rank;
  dec->interleave = code.interleave;
  dec->rnti_count = job->rnti_count;
  for (i = 0; i < job->rnti_count; i++) dec->rnti[i] = job->rnti[i] & 0xffffu;
  for (i = 0; i < code.a; i++)
    dec->column[i] = gal_crc24c_column(code.a + 23 - i);
  dec->abandon_threshold = gal_abandon_theta(job->abandon_threshold, code.mode);
  dec->trace = trace;
  dec->pool[0].crc_state = gal_crc_init_state(code.a);
  dec->pool[0].rnti_mask = (1u << job->rnti_count) - 1;

  if (trace)
    fprintf(trace, "begin a %d e %d n %d list %d class_mask 0x%03x nodes %d\n",
            job->a, job->e, code.n, job->list_size,
            job->class_mask, count);

  end = decoder_run(dec, records, count, &result->nodes, &result->decided);
  result->list_steps = dec->list_steps;
  result->early_end = end;
  result->cycles = gal_schedule_cycles(records, result->nodes, code.n_log2,
                                       job->list_size, NULL);

  if (!end)
    for (s = 0; s < GAL_LIST_MAX; s++) {
      path_t *path;
      if (!dec->slot_valid[s]) continue;
      path = slot_path(dec, s);
      if (path->flag) continue;
      if (winner < 0 || path->pm < slot_path(dec, winner)->pm) winner = s;
    }

  result->status = winner >= 0;
  if (winner >= 0) {
    path_t *path = slot_path(dec, winner);
    uint8_t c[GAL_K_MAX];
    memcpy(result->u, path->u, (size_t)code.n);
    for (i = 0; i < code.k; i++)
      c[code.interleave[i]] = path->u[code.info_pos[i]];
    for (i = 0; i < code.a; i++) result->payload[i] = c[i];
    for (i = 0; i < GAL_RNTI_MAX; i++)
      if (path->rnti_mask & (1u << i)) break;
    result->rnti_index = i;
    result->abs_metric = path->pm + dec->acc;
  }

  if (trace) {
    if (winner >= 0)
      fprintf(trace, "end hit slot %d rnti %d metric %d\n", winner,
              result->rnti_index, result->abs_metric);
    else
      fprintf(trace, "end miss %s\n",
              end == 2 ? "abandoned" : end == 1 ? "flagged" : "no_path");
  }
  if (opened) fclose(trace);
  free(dec);
  return result->status;
}

int gal_decode_core_pc(int n_log2, const uint8_t *frozen,
                       const uint8_t *parity, const int16_t *root_llr,
                       int list_size, uint32_t class_mask, uint8_t *u_out,
                       uint8_t *x_out) {
  gal_node_rec_t records[GAL_TREE_N_MAX];
  decoder_t *dec;
  int count, nodes, decided, s, winner = -1, metric, n = 1 << n_log2;

  if (!valid_list_size(list_size) || n_log2 < 0 ||
      n_log2 > GAL_TREE_LOG_N_MAX)
    return -1;
  count = gal_schedule_build_pc(frozen, parity, n_log2, class_mask, records,
                                GAL_TREE_N_MAX);
  dec = decoder_new(n_log2, frozen, root_llr, list_size);
  dec->parity = parity;
  decoder_run(dec, records, count, &nodes, &decided);
  for (s = 0; s < GAL_LIST_MAX; s++)
    if (dec->slot_valid[s] &&
        (winner < 0 || slot_path(dec, s)->pm < slot_path(dec, winner)->pm))
      winner = s;
  metric = slot_path(dec, winner)->pm + dec->acc;
  if (u_out) memcpy(u_out, slot_path(dec, winner)->u, (size_t)n);
  if (x_out) memcpy(x_out, slot_path(dec, winner)->beta[n_log2], (size_t)n);
  free(dec);
  return metric;
}

int gal_decode_core(int n_log2, const uint8_t *frozen, const int16_t *root_llr,
                    int list_size, uint32_t class_mask, uint8_t *u_out,
                    uint8_t *x_out) {
  return gal_decode_core_pc(n_log2, frozen, NULL, root_llr, list_size,
                            class_mask, u_out, x_out);
}

int gal_node_decode_single(int node_class, int level, const int16_t *llr,
                           int list_size, gal_node_cand_t *survivors) {
  static uint8_t frozen[GAL_NODE_MAX];
  gal_node_rec_t node;
  decoder_t *dec;
  int size = 1 << level, s, count = 0, k;
  int16_t root[GAL_NODE_MAX];

  if ((1 << level) > GAL_NODE_MAX || !valid_list_size(list_size)) return -1;
  for (k = 0; k < size; k++) root[k] = llr[k];
  dec = decoder_new(level, frozen, root, list_size);
  node.level = level;
  node.index = 0;
  node.node_class = node_class;
  decode_node(dec, &node, 1);
  for (s = 0; s < GAL_LIST_MAX; s++) {
    if (!dec->slot_valid[s]) continue;
    survivors[count].x = slot_path(dec, s)->x;
    survivors[count].metric = slot_path(dec, s)->pm + dec->acc;
    count++;
  }
  free(dec);
  return count;
}

/* plain forms of the DPI functions */

int gal_model_schedule(int a, int e, int class_mask, int *records, int max) {
  gal_code_t code;
  gal_node_rec_t list[GAL_N_MAX];
  int count, i;
  if (gal_code_build(a, e, &code) != 0) return -1;
  count = gal_schedule_build(code.frozen, code.n_log2, (uint32_t)class_mask,
                             list, GAL_N_MAX);
  for (i = 0; i < count && i < max; i++) {
    records[3 * i] = list[i].level;
    records[3 * i + 1] = list[i].index;
    records[3 * i + 2] = list[i].node_class;
  }
  return count;
}

int gal_model_frozen(int a, int e, unsigned char *frozen) {
  gal_code_t code;
  int i;
  if (gal_code_build(a, e, &code) != 0) return -1;
  for (i = 0; i < code.n; i++) frozen[i] = code.frozen[i];
  return code.n;
}

/* uplink control information */

static uint32_t uci_crc_column(int power, int crc_len) {
  uint32_t poly = crc_len == 6 ? GAL_CRC6_POLY : GAL_CRC11_POLY;
  uint32_t remainder = 1;
  int i;
  for (i = 0; i < power; i++) {
    remainder <<= 1;
    if (remainder & (1u << crc_len)) remainder ^= poly;
  }
  return remainder;
}

static int popcount(int value) {
  int count = 0;
  while (value) {
    count += value & 1;
    value >>= 1;
  }
  return count;
}

int gal_uci_code_build(int a, int crc_len, int pc_count, int e,
                       gal_uci_code_t *code) {
  uint8_t prefrozen[GAL_TREE_N_MAX];
  int16_t chosen[GAL_TREE_N_MAX]; /* most reliable first */
  int k = a + crc_len, total = k + pc_count;
  int n_log2, n, mode, i, count;

  memset(code, 0, sizeof(*code));
  if (a < 1 || e < total || e > GAL_E_MAX) return -1;
  code_shape(k, e, GAL_TREE_LOG_N_MAX, &n_log2, &mode);
  n = 1 << n_log2;

  code->a = a;
  code->crc_len = crc_len;
  code->k = k;
  code->pc_count = pc_count;
  code->pc_wm = pc_count && e - k + 3 > 192;
  code->e = e;
  code->n_log2 = n_log2;
  code->n = n;
  code->mode = mode;

  code_prefrozen(n, e, mode, code->subblock, prefrozen);

  /* information set, data and parity-check positions */
  count = 0;
  for (i = 1023; i >= 0 && count < total; i--) {
    int index = gal_reliability[i];
    if (index >= n || prefrozen[index]) continue;
    chosen[count++] = (int16_t)index;
  }
  if (count < total) return -1;
  for (i = 0; i < n; i++) code->frozen[i] = 1;
  for (i = 0; i < total; i++) code->frozen[chosen[i]] = 0;
  for (i = k + code->pc_wm; i < total; i++) code->parity[chosen[i]] = 1;
  if (code->pc_wm) {
    int best = -1;
    for (i = 0; i < k; i++)
      if (best < 0 || popcount(chosen[i]) < popcount(chosen[best])) best = i;
    code->parity[chosen[best]] = 1;
  }

  count = 0;
  for (i = 0; i < n; i++) {
    code->info_rank[i] = -1;
    if (!code->frozen[i] && !code->parity[i]) {
      code->info_pos[count] = (int16_t)i;
      code->info_rank[i] = (int16_t)count;
      count++;
    }
  }
  for (i = 0; i < k; i++) code->identity[i] = (int16_t)i;
  return count == k ? 0 : -1;
}

int gal_uci_plan(int a, int e_uci, gal_uci_plan_t *plan) {
  int crc_len, pc_count, segment_bits;

  memset(plan, 0, sizeof(*plan));
  if (a < GAL_UCI_A_MIN || a > GAL_UCI_A_MAX || e_uci < 1) return -1;
  plan->a = a;
  plan->e_uci = e_uci;
  plan->segments = a >= 1013 || (a >= 360 && e_uci >= 1088) ? 2 : 1;
  plan->filler = plan->segments == 2 && (a & 1);
  plan->e = e_uci / plan->segments;
  segment_bits = (a + plan->segments - 1) / plan->segments;
  crc_len = a <= 19 ? 6 : 11;
  pc_count = a <= 19 ? GAL_UCI_PC_MAX : 0;
  if (plan->e > GAL_E_MAX || segment_bits + crc_len + pc_count > plan->e)
    return -1;
  return gal_uci_code_build(segment_bits, crc_len, pc_count, plan->e,
                            &plan->code);
}

/* triangle of TS 38.212 section 5.4.1.3 read column by column */
int gal_uci_interleave_order(int e, int16_t *order) {
  int side = 0, row, column, j = 0;
  while (side * (side + 1) / 2 < e) side++;
  for (column = 0; column < side; column++)
    for (row = 0; row < side - column; row++) {
      int index = row * side - row * (row - 1) / 2 + column;
      if (index < e) order[j++] = (int16_t)index;
    }
  return side;
}

int gal_uci_segment_encode(const gal_uci_code_t *code, const uint8_t *bits,
                           uint8_t *coded) {
  uint8_t c[GAL_TREE_N_MAX], x[GAL_TREE_N_MAX], selected[GAL_E_MAX];
  int16_t order[GAL_E_MAX];
  uint32_t state = 0, reg = 0;
  int i, n = code->n, k = 0;

  for (i = 0; i < code->a; i++) {
    c[i] = bits[i] & 1;
    if (c[i]) state ^= uci_crc_column(code->k - 1 - i, code->crc_len);
  }
  for (i = 0; i < code->crc_len; i++)
    c[code->a + i] = (state >> (code->crc_len - 1 - i)) & 1;

  for (i = 0; i < n; i++) {
    reg = pc_rotate(reg);
    if (code->parity[i]) {
      x[i] = reg & 1;
    } else if (!code->frozen[i]) {
      x[i] = c[k++];
      reg ^= x[i];
    } else {
      x[i] = 0;
    }
  }
  transform_bits(x, n);

  select_bits(code->mode, n, code->e, code->subblock, x, selected);
  gal_uci_interleave_order(code->e, order);
  for (i = 0; i < code->e; i++) coded[i] = selected[order[i]];
  return 0;
}

int gal_uci_encode(const uint8_t *payload, int a, int e_uci, uint8_t *coded) {
  gal_uci_plan_t plan;
  uint8_t bits[GAL_TREE_N_MAX];
  int r, i, start = 0;

  if (gal_uci_plan(a, e_uci, &plan) != 0) return -1;
  for (r = 0; r < plan.segments; r++) {
    int head = r == 0 && plan.filler, count = plan.code.a - head;
    for (i = 0; i < head; i++) bits[i] = 0;
    for (i = 0; i < count; i++) bits[head + i] = payload[start + i] & 1;
    start += count;
    gal_uci_segment_encode(&plan.code, bits, coded + r * plan.e);
  }
  for (i = plan.segments * plan.e; i < e_uci; i++) coded[i] = 0;
  return 0;
}

void gal_uci_rate_recover(const gal_uci_code_t *code, const int8_t *received,
                          int16_t *root_llr) {
  int8_t channel[GAL_E_MAX];
  int16_t order[GAL_E_MAX];
  int j;
  gal_uci_interleave_order(code->e, order);
  for (j = 0; j < code->e; j++) channel[order[j]] = received[j];
  recover_root(code->n, code->e, code->mode, code->subblock, channel,
               root_llr);
}

static int uci_segment_decode(const gal_uci_code_t *code,
                              const gal_uci_job_t *job, const int8_t *received,
                              int filler, FILE *trace, uint8_t *bits,
                              int *abs_metric,
                              int *early_end, int *list_steps, int *nodes) {
  int16_t root[GAL_TREE_N_MAX];
  gal_node_rec_t records[GAL_TREE_N_MAX];
  decoder_t *dec;
  int count, decided, s, i, winner = -1, end;

  gal_uci_rate_recover(code, received, root);
  count = gal_schedule_build_pc(code->frozen, code->parity, code->n_log2,
                                job->class_mask, records, GAL_TREE_N_MAX);

  dec = decoder_new(code->n_log2, code->frozen, root, job->list_size);
  dec->parity = code->parity;
  dec->crc_on = 1;
  dec->uplink = 1;
  dec->crc_len = code->crc_len;
  dec->filler = filler;
  dec->a = code->a;
  dec->info_rank = code->info_rank;
  dec->interleave = code->identity;
  for (i = 0; i < code->a; i++)
    dec->column[i] = uci_crc_column(code->k - 1 - i, code->crc_len);
  dec->trace = trace;

  if (trace)
    fprintf(trace,
            "begin uci a %d e %d n %d pc %d wm %d list %d class_mask 0x%03x "
            "nodes %d\n",
            code->a, code->e, code->n, code->pc_count, code->pc_wm,
            job->list_size, job->class_mask, count);

  end = decoder_run(dec, records, count, nodes, &decided);
  *list_steps = dec->list_steps;
  *early_end = end;
  if (!end)
    for (s = 0; s < GAL_LIST_MAX; s++) {
      path_t *path;
      if (!dec->slot_valid[s]) continue;
      path = slot_path(dec, s);
      if (path->flag) continue;
      if (winner < 0 || path->pm < slot_path(dec, winner)->pm) winner = s;
    }

  *abs_metric = -1;
  if (winner >= 0) {
    path_t *path = slot_path(dec, winner);
    for (i = 0; i < code->a; i++) bits[i] = path->u[code->info_pos[i]];
    *abs_metric = path->pm + dec->acc;
  }
  if (trace) {
    if (winner >= 0)
      fprintf(trace, "end hit slot %d rnti 0 metric %d\n", winner,
              *abs_metric);
    else
      fprintf(trace, "end miss %s\n", end == 1 ? "flagged" : "no_path");
  }
  free(dec);
  return winner >= 0;
}

int gal_uci_decode(const gal_uci_job_t *job, const int8_t *channel_llr,
                   gal_uci_result_t *result) {
  gal_uci_plan_t plan;
  FILE *trace = job->trace;
  int r, i, start = 0, opened = 0, passed = 1;

  memset(result, 0, sizeof(*result));
  result->status = -1;
  if (!valid_list_size(job->list_size)) return -1;
  if (gal_uci_plan(job->a, job->e_uci, &plan) != 0) return -1;
  result->segments = plan.segments;

  if (!trace) {
    const char *name = getenv("GAL_MODEL_TRACE");
    if (name && *name) {
      trace = fopen(name, "a");
      opened = trace != NULL;
    }
  }

  for (r = 0; r < plan.segments; r++) {
    uint8_t bits[GAL_TREE_N_MAX];
    int head = r == 0 && plan.filler, steps = 0, nodes = 0;
    int ok = uci_segment_decode(&plan.code, job, channel_llr + r * plan.e,
                                head, trace, bits, &result->abs_metric[r],
                                &result->early_end[r], &steps, &nodes);
    result->segment_status[r] = ok;
    result->list_steps += steps;
    result->nodes += nodes;
    if (ok)
      for (i = head; i < plan.code.a; i++)
        result->payload[start + i - head] = bits[i];
    start += plan.code.a - head;
    passed &= ok;
  }
  if (!passed) memset(result->payload, 0, sizeof(result->payload));
  result->status = passed;
  if (opened) fclose(trace);
  return result->status;
}

int gal_model_uci_code(int a, int e_uci, int *n_log2, int *mode,
                       unsigned char *frozen, unsigned char *parity) {
  gal_uci_plan_t plan;
  int i;
  if (gal_uci_plan(a, e_uci, &plan) != 0) return -1;
  *n_log2 = plan.code.n_log2;
  *mode = plan.code.mode;
  for (i = 0; i < plan.code.n; i++) {
    frozen[i] = plan.code.frozen[i];
    parity[i] = plan.code.parity[i];
  }
  return plan.segments;
}
