#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gal_model.h"
#include "gal_model_rng.h"

static int failures;

#define CHECK(condition, ...)          \
  do {                                 \
    if (!(condition)) {                \
      failures++;                      \
      if (failures <= 20) {            \
        printf("FAIL: " __VA_ARGS__);  \
        printf("\n");                  \
      }                                \
    }                                  \
  } while (0)

static void encode_u(const uint8_t *u, uint8_t *x, int n) {
  int half, block, i;
  memcpy(x, u, (size_t)n);
  for (half = 1; half < n; half <<= 1)
    for (block = 0; block < n; block += 2 * half)
      for (i = 0; i < half; i++) x[block + i] ^= x[block + i + half];
}

static int root_metric(const int16_t *llr, const uint8_t *x, int n) {
  int i, metric = 0;
  for (i = 0; i < n; i++)
    if (x[i] != (llr[i] < 0)) metric += llr[i] < 0 ? -llr[i] : llr[i];
  return metric;
}

/* parity-check bit i: XOR of the data bits at j < i with j = i mod 5 */
static void place_parity(uint8_t *u, const uint8_t *frozen,
                         const uint8_t *parity, int n) {
  int i, j;
  for (i = 0; i < n; i++) {
    if (!parity[i]) continue;
    u[i] = 0;
    for (j = i % 5; j < i; j += 5)
      if (!frozen[j] && !parity[j]) u[i] ^= u[j];
  }
}

/* a small code: data and parity-check positions drawn from the reliable end */
static int draw_code(gal_rng_t *rng, int n, int data, uint8_t *frozen,
                     uint8_t *parity, uint8_t *info) {
  static const int16_t reliability_16[16] = {0, 1, 2, 4, 8, 3, 5, 9,
                                             6, 10, 12, 7, 11, 13, 14, 15};
  int16_t order[32];
  int i, count = 0, total = data + GAL_UCI_PC_MAX;

  /* at N = 32 the highest indices stand in for the reliable end */
  for (i = 0; i < n; i++) order[i] = n == 16 ? reliability_16[i] : (int16_t)i;
  memset(frozen, 1, (size_t)n);
  memset(parity, 0, (size_t)n);
  for (i = n - total; i < n; i++) frozen[order[i]] = 0;
  /* three parity-check positions among the information set, at random */
  count = 0;
  while (count < GAL_UCI_PC_MAX) {
    int pick = order[n - total + gal_rng_range(rng, 0, total - 1)];
    if (!parity[pick]) {
      parity[pick] = 1;
      count++;
    }
  }
  count = 0;
  for (i = 0; i < n; i++)
    if (!frozen[i] && !parity[i]) info[count++] = (uint8_t)i;
  return count;
}

static void check_parity_leaf(gal_rng_t *rng, int n_log2, int data,
                              int trials, uint32_t class_mask) {
  int n = 1 << n_log2, trial, i, equal = 0;
  gal_node_rec_t records[64];

  for (trial = 0; trial < trials; trial++) {
    uint8_t frozen[32], parity[32], info[32], u[32], x[32], u_dec[32],
        x_dec[32], x_check[32], u_check[32];
    int16_t llr[32];
    int best = 1 << 30, metric, word, count, pc_leaves = 0;

    draw_code(rng, n, data, frozen, parity, info);
    count = gal_schedule_build_pc(frozen, parity, n_log2, class_mask, records,
                                  64);
    for (i = 0; i < count; i++) {
      int size = 1 << records[i].level, base = records[i].index * size, k;
      if (records[i].node_class == GAL_NODE_PCHECK) {
        CHECK(records[i].level == 0 && parity[base],
              "parity-check leaf at a non-parity position %d", base);
        pc_leaves++;
      } else {
        for (k = 0; k < size; k++)
          CHECK(!parity[base + k], "node of class %d covers parity position %d",
                records[i].node_class, base + k);
      }
    }
    CHECK(pc_leaves == GAL_UCI_PC_MAX, "%d parity-check leaves", pc_leaves);

    memset(u, 0, sizeof(u));
    for (i = 0; i < data; i++) u[info[i]] = gal_rng_next(rng) & 1;
    place_parity(u, frozen, parity, n);
    encode_u(u, x, n);
    for (i = 0; i < n; i++) {
      double value = (x[i] ? -1.0 : 1.0) + 0.9 * gal_rng_gauss(rng);
      int q = (int)(value * 1.5 + (value < 0 ? -0.5 : 0.5));
      llr[i] = (int16_t)(q > 3 ? 3 : q < -3 ? -3 : q);
    }
    for (word = 0; word < (1 << data); word++) {
      uint8_t uu[32], xx[32];
      memset(uu, 0, sizeof(uu));
      for (i = 0; i < data; i++) uu[info[i]] = (word >> i) & 1;
      place_parity(uu, frozen, parity, n);
      encode_u(uu, xx, n);
      metric = root_metric(llr, xx, n);
      if (metric < best) best = metric;
    }

    metric = gal_decode_core_pc(n_log2, frozen, parity, llr, 8, class_mask,
                                u_dec, x_dec);
    encode_u(u_dec, x_check, n);
    CHECK(memcmp(x_check, x_dec, (size_t)n) == 0, "n=%d re-encode", n);
    memcpy(u_check, u_dec, (size_t)n);
    place_parity(u_check, frozen, parity, n);
    CHECK(memcmp(u_check, u_dec, (size_t)n) == 0,
          "n=%d winner breaks the parity-check rule", n);
    for (i = 0; i < n; i++)
      CHECK(!(frozen[i] && u_dec[i]), "n=%d frozen bit %d set", n, i);
    CHECK(metric == root_metric(llr, x_dec, n), "n=%d metric %d root %d", n,
          metric, root_metric(llr, x_dec, n));
    CHECK(metric >= best, "n=%d metric %d below ML %d", n, metric, best);
    if ((1 << data) <= GAL_LIST_MAX)
      CHECK(metric == best,
            "n=%d data=%d list keeps every word, metric %d ML %d", n, data,
            metric, best);
    equal += metric == best;
  }
  printf("parity-check leaf n=%d data=%d mask 0x%03x: list-8 winner is ML in "
         "%d of %d\n",
         n, data, class_mask, equal, trials);
  CHECK(equal * 10 >= trials * 9, "n=%d ML rate below 90%%", n);
}

/* 32 copies of each root position, summed in received order with saturation */
static void check_copies(gal_rng_t *rng, int trials) {
  gal_uci_plan_t plan;
  int trial, i, saturated = 0;

  CHECK(gal_uci_plan(12, 8192, &plan) == 0 && plan.code.n == 256 &&
            plan.code.mode == GAL_RM_REPETITION,
        "a=12 e_uci=8192 is a repetition code of n=256");
  for (trial = 0; trial < trials; trial++) {
    int8_t received[GAL_E_MAX], e_llr[GAL_E_MAX];
    int16_t root[GAL_TREE_N_MAX];
    int sum[256], side = 0, row, column, j = 0, e = plan.e;
    int bias = gal_rng_range(rng, -31, 31);

    for (i = 0; i < e; i++) {
      int value = gal_rng_range(rng, 0, 3) ? bias : gal_rng_range(rng, -32, 31);
      received[i] = (int8_t)value;
    }
    gal_uci_rate_recover(&plan.code, received, root);

    /* the triangle written out here, rows of side - r cells */
    while (side * (side + 1) / 2 < e) side++;
    for (column = 0; column < side; column++)
      for (row = 0; row < side - column; row++) {
        int index = 0, r;
        for (r = 0; r < row; r++) index += side - r;
        index += column;
        if (index < e) e_llr[index] = received[j++];
      }
    CHECK(j == e, "triangle holds %d of %d", j, e);
    for (i = 0; i < 256; i++) sum[i] = 0;
    for (i = 0; i < e; i++) {
      int value = sum[i % 256] + e_llr[i];
      sum[i % 256] = value > 127 ? 127 : value < -127 ? -127 : value;
    }
    for (i = 0; i < 256; i++) {
      CHECK(root[plan.code.subblock[i]] == sum[i],
            "copy sum y%d: root %d expected %d", i, root[plan.code.subblock[i]],
            sum[i]);
      saturated += sum[i] == 127 || sum[i] == -127;
    }
  }
  printf("32 copies: %d trials, %d of %d sums at saturation\n", trials,
         saturated, trials * 256);
  CHECK(saturated > 0, "no sum reached saturation");
}

/* every job that the interface rule accepts has a code */
static void check_survey(void) {
  int a, e, valid = 0, built = 0, shown = 0;
  for (a = GAL_UCI_A_MIN; a <= 1012; a++) {
    int crc_len = a <= 19 ? 6 : 11, pc = a <= 19 ? GAL_UCI_PC_MAX : 0;
    int k = a + crc_len;
    for (e = k + pc; e <= GAL_TREE_N_MAX; e++) {
      gal_uci_code_t code;
      valid++;
      if (gal_uci_code_build(a, crc_len, pc, e, &code) == 0) {
        built++;
      } else if (shown++ < 5) {
        printf("segment a'=%d e_r=%d passes the interface rule, no code\n", a,
               e);
      }
    }
  }
  printf("survey: %d segment codes with e_r up to 1,024 pass the interface "
         "rule, %d have a code\n",
         valid, built);
  CHECK(valid == built, "%d valid segment codes without a code", valid - built);
}

/* clean frames through the float reference, with and without parity checks */
static void check_float(gal_rng_t *rng) {
  static const int jobs[][2] = {{16, 240}, {12, 21}, {19, 8192}, {400, 1024},
                                {1013, 4001}};
  int job, trial, i;
  for (job = 0; job < 5; job++) {
    int a = jobs[job][0], e_uci = jobs[job][1];
    for (trial = 0; trial < 4; trial++) {
      uint8_t payload[GAL_UCI_A_MAX], coded[GAL_UCI_E_MAX], bits[1024];
      static double soft[GAL_UCI_E_MAX];
      gal_uci_plan_t plan;
      int r, start = 0, ok = 1;
      gal_uci_plan(a, e_uci, &plan);
      for (i = 0; i < a; i++) payload[i] = gal_rng_next(rng) & 1;
      gal_uci_encode(payload, a, e_uci, coded);
      for (i = 0; i < e_uci; i++)
        soft[i] = (coded[i] ? -1.0 : 1.0) * (0.5 + gal_rng_uniform(rng));
      for (r = 0; r < plan.segments; r++) {
        int head = r == 0 && plan.filler;
        if (gal_float_uci_decode(&plan.code, soft + r * plan.e, 8, bits) != 1) {
          ok = 0;
          break;
        }
        ok &= !head || bits[0] == 0;
        ok &= memcmp(bits + head, payload + start,
                     (size_t)(plan.code.a - head)) == 0;
        start += plan.code.a - head;
      }
      CHECK(ok, "float clean frame a=%d e_uci=%d", a, e_uci);
    }
  }
  printf("float reference: clean frames of 5 jobs decoded\n");
}

/* counts of the algorithm chapter, section Uplink decode cycle count */
static void check_counts(void) {
  static const int rows[][6] = {
      /* a, e_uci, list, nodes, list steps, cycles */
      {200, 1024, 8, 45, 120, 887},    {200, 1024, 4, 45, 76, 623},
      {200, 1024, 2, 45, 50, 467},     {200, 1024, 1, 45, 50, 467},
      {400, 1024, 8, 53, 207, 1433},   {1012, 1087, 8, 32, 224, 1472},
      {1706, 16385, 8, 49, 279, 1853}, {16, 240, 8, 21, 27, 225},
      {12, 8192, 8, 22, 26, 222},      {12, 21, 8, 13, 24, 181}};
  /* the A = 12, E_UCI = 24 example: level, index and class of node 0 to 4 */
  static const int head[][3] = {{2, 0, GAL_NODE_REP},
                                {0, 4, GAL_NODE_PCHECK},
                                {0, 5, GAL_NODE_RATE1},
                                {1, 3, GAL_NODE_RATE1},
                                {0, 8, GAL_NODE_PCHECK}};
  gal_node_rec_t records[GAL_TREE_N_MAX];
  gal_uci_plan_t plan;
  int i, count, steps, cycles;

  for (i = 0; i < 10; i++) {
    const int *row = rows[i];
    CHECK(gal_uci_plan(row[0], row[1], &plan) == 0, "a=%d e_uci=%d invalid",
          row[0], row[1]);
    count = gal_schedule_build_pc(plan.code.frozen, plan.code.parity,
                                  plan.code.n_log2, GAL_CLASS_MASK_BUILD,
                                  records, GAL_TREE_N_MAX);
    cycles = gal_schedule_cycles(records, count, plan.code.n_log2, row[2],
                                 &steps);
    CHECK(count == row[3] && steps == row[4] && cycles == row[5],
          "a=%d e_uci=%d list %d: nodes %d steps %d cycles %d", row[0], row[1],
          row[2], count, steps, cycles);
  }

  gal_uci_plan(12, 24, &plan);
  count = gal_schedule_build_pc(plan.code.frozen, plan.code.parity,
                                plan.code.n_log2, GAL_CLASS_MASK_BUILD,
                                records, GAL_TREE_N_MAX);
  for (i = 0; i < 5; i++)
    CHECK(count > i && records[i].level == head[i][0] &&
              records[i].index == head[i][1] &&
              records[i].node_class == head[i][2],
          "a=12 e_uci=24 node %d", i);
  CHECK(plan.code.parity[4] && plan.code.parity[8] && plan.code.parity[16],
        "a=12 e_uci=24 parity-check positions");

  /* the deinterleaver example of E_r = 8 */
  {
    static const int16_t received[8] = {0, 4, 7, 1, 5, 2, 6, 3};
    int16_t order[8];
    CHECK(gal_uci_interleave_order(8, order) == 4 &&
              memcmp(order, received, sizeof(order)) == 0,
          "e_r=8 received order");
  }

  /* the two jobs whose root is one node */
  gal_uci_plan(20, 32, &plan);
  count = gal_schedule_build_pc(plan.code.frozen, plan.code.parity,
                                plan.code.n_log2, GAL_CLASS_MASK_BUILD,
                                records, GAL_TREE_N_MAX);
  CHECK(count == 1 && records[0].node_class == GAL_NODE_SPC,
        "a=20 e_uci=32 root is one SPC node");
  gal_uci_plan(21, 32, &plan);
  count = gal_schedule_build_pc(plan.code.frozen, plan.code.parity,
                                plan.code.n_log2, GAL_CLASS_MASK_BUILD,
                                records, GAL_TREE_N_MAX);
  CHECK(count == 1 && records[0].node_class == GAL_NODE_RATE1,
        "a=21 e_uci=32 root is one RATE1 node");
  printf("schedule counts: 10 rows, the a=12 e_uci=24 example, the e_r=8 "
         "received order and the two one-node roots\n");
}

int main(int argc, char **argv) {
  gal_rng_t rng;
  rng.state = argc > 1 ? strtoull(argv[1], NULL, 0) : 1;

  check_parity_leaf(&rng, 4, 3, 2000, GAL_CLASS_MASK_BUILD);
  check_parity_leaf(&rng, 4, 3, 2000, GAL_CLASS_MASK_BASIC);
  check_parity_leaf(&rng, 4, 8, 1000, GAL_CLASS_MASK_BUILD);
  check_parity_leaf(&rng, 5, 12, 500, GAL_CLASS_MASK_BUILD);
  check_parity_leaf(&rng, 5, 12, 500, GAL_CLASS_MASK_BASIC);
  check_counts();
  check_copies(&rng, 20);
  check_survey();
  check_float(&rng);

  if (failures) {
    printf("gal_model_ucitest: %d failures\n", failures);
    return 1;
  }
  printf("gal_model_ucitest: pass\n");
  return 0;
}
