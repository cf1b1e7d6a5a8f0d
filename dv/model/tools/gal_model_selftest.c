#include <math.h>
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

/* every CRC bit comes after the payload bits that feed it */
static void check_crc_order(void) {
  int a, m, j, k, checked = 0;
  for (a = 1; a <= GAL_A_MAX; a++) {
    gal_code_t code;
    int position[GAL_K_MAX];
    gal_code_build(a, 8192, &code);
    for (k = 0; k < code.k; k++) position[code.interleave[k]] = k;
    for (m = 0; m < GAL_CRC_LEN; m++)
      for (j = 0; j < a; j++)
        if ((gal_crc24c_column(a + 23 - j) >> (23 - m)) & 1) {
          CHECK(position[j] < position[a + m],
                "crc order a=%d crc bit %d before payload bit %d", a, m, j);
          checked++;
        }
  }
  printf("crc order: %d dependencies checked\n", checked);
}

/* every valid (A, E) up to 1,024 has a code with K information bits */
static void check_all_codes(void) {
  int a, e, built = 0;
  for (a = 1; a <= GAL_A_MAX; a++)
    for (e = a + GAL_CRC_LEN; e <= 1024; e++) {
      gal_code_t code;
      int i, information = 0;
      if (gal_code_build(a, e, &code) != 0) {
        CHECK(0, "no code for a=%d e=%d", a, e);
        continue;
      }
      for (i = 0; i < code.n; i++) information += !code.frozen[i];
      CHECK(information == code.k && code.k <= code.n,
            "a=%d e=%d has %d information bits", a, e, information);
      if (e >= 512) CHECK(code.mode == GAL_RM_REPETITION, "a=%d e=%d mode", a, e);
      built++;
    }
  printf("construction: %d codes with E up to 1024 built\n", built);
}

/* the bit-serial parity state agrees with the encoder's CRC */
static void check_crc_state(gal_rng_t *rng) {
  int trial;
  for (trial = 0; trial < 2000; trial++) {
    int a = gal_rng_range(rng, 1, GAL_A_MAX), i, m;
    uint8_t payload[GAL_A_MAX], c[GAL_K_MAX];
    uint32_t rnti = (uint32_t)gal_rng_range(rng, 0, 65535), state;
    for (i = 0; i < a; i++) payload[i] = gal_rng_next(rng) & 1;
    gal_crc_attach(payload, a, rnti, c);
    state = gal_crc_init_state(a);
    for (i = 0; i < a; i++)
      if (payload[i]) state ^= gal_crc24c_column(a + 23 - i);
    for (m = 0; m < GAL_CRC_LEN; m++)
      CHECK(c[a + m] == (((state ^ rnti) >> (23 - m)) & 1),
            "crc state a=%d bit %d", a, m);
  }
}

static int draw_e(gal_rng_t *rng, int k, int wanted_mode) {
  int e, n_log2, mode, tries;
  for (tries = 0; tries < 1000; tries++) {
    int top = gal_rng_range(rng, 0, 9) == 0 ? GAL_E_MAX : 1100;
    e = gal_rng_range(rng, k, top);
    if (gal_model_code_params(k - GAL_CRC_LEN, e, &n_log2, &mode) == 0 &&
        mode == wanted_mode)
      return e;
  }
  return -1;
}

/* the winner's u holds exactly the re-encoded payload and CRC */
static int u_consistent(const gal_code_t *code, const gal_result_t *result,
                        uint32_t rnti) {
  uint8_t c[GAL_K_MAX];
  int i;
  gal_crc_attach(result->payload, code->a, rnti, c);
  for (i = 0; i < code->n; i++)
    if (code->frozen[i] && result->u[i]) return 0;
  for (i = 0; i < code->k; i++)
    if (result->u[code->info_pos[i]] != c[code->interleave[i]]) return 0;
  return 1;
}

static void check_clean_frames(gal_rng_t *rng, int frames) {
  static const int lists[4] = {1, 2, 4, 8};
  static const uint32_t masks[2] = {GAL_CLASS_MASK_BUILD, GAL_CLASS_MASK_BASIC};
  int count[3] = {0, 0, 0}, frame;

  for (frame = 0; frame < frames; frame++) {
    int wanted = frame % 3, a, e, i, sent, expect;
    gal_job_t job;
    gal_result_t result;
    gal_code_t code;
    uint8_t payload[GAL_A_MAX], coded[GAL_E_MAX];
    int8_t llr[GAL_E_MAX];

    do {
      a = gal_rng_range(rng, 1, GAL_A_MAX);
      e = draw_e(rng, a + GAL_CRC_LEN, wanted);
    } while (e < 0);
    gal_code_build(a, e, &code);
    count[code.mode]++;

    memset(&job, 0, sizeof(job));
    job.a = a;
    job.e = e;
    job.list_size = lists[frame % 4];
    job.rnti_count = gal_rng_range(rng, 1, 4);
    job.class_mask = masks[(frame / 4) % 2];
    for (i = 0; i < job.rnti_count; i++)
      job.rnti[i] = (uint32_t)gal_rng_range(rng, 0, 65535);
    sent = gal_rng_range(rng, 0, job.rnti_count - 1);
    expect = sent;
    for (i = 0; i < sent; i++)
      if (job.rnti[i] == job.rnti[sent]) {
        expect = i;
        break;
      }
    for (i = 0; i < a; i++) payload[i] = gal_rng_next(rng) & 1;
    gal_encode(&code, payload, job.rnti[sent], coded);
    for (i = 0; i < e; i++) {
      int magnitude = gal_rng_range(rng, 1, 31);
      llr[i] = (int8_t)(coded[i] ? -magnitude : magnitude);
    }

    CHECK(gal_decode(&job, llr, &result) == 1,
          "clean frame %d a=%d e=%d mode=%d list=%d no hit", frame, a, e,
          code.mode, job.list_size);
    if (result.status != 1) continue;
    CHECK(memcmp(result.payload, payload, (size_t)a) == 0,
          "clean frame %d a=%d e=%d payload", frame, a, e);
    CHECK(result.rnti_index == expect, "clean frame %d rnti %d expected %d",
          frame, result.rnti_index, expect);
    CHECK(result.abs_metric == 0, "clean frame %d metric %d", frame,
          result.abs_metric);
    CHECK(result.nodes == result.node_count, "clean frame %d ended early",
          frame);
    CHECK(u_consistent(&code, &result, job.rnti[sent]),
          "clean frame %d u vector", frame);
  }
  printf("clean frames: %d repetition, %d puncturing, %d shortening\n",
         count[0], count[1], count[2]);
}

/*
 * A frame sent under another RNTI. A hit is a false alarm and must still be
 * a valid codeword under the RNTI it names.
 */
static void check_wrong_rnti(gal_rng_t *rng, int frames) {
  int frame, early = 0, hits = 0;
  for (frame = 0; frame < frames; frame++) {
    int a = gal_rng_range(rng, 1, GAL_A_MAX), i;
    int e = gal_rng_range(rng, a + GAL_CRC_LEN, 1000);
    gal_job_t job;
    gal_result_t result;
    gal_code_t code;
    uint8_t payload[GAL_A_MAX], coded[GAL_E_MAX];
    int8_t llr[GAL_E_MAX];
    uint32_t sent = (uint32_t)gal_rng_range(rng, 0, 65535);

    gal_code_build(a, e, &code);
    memset(&job, 0, sizeof(job));
    job.a = a;
    job.e = e;
    job.list_size = 8;
    job.rnti_count = 2;
    job.class_mask = GAL_CLASS_MASK_BUILD;
    do {
      job.rnti[0] = (uint32_t)gal_rng_range(rng, 0, 65535);
      job.rnti[1] = (uint32_t)gal_rng_range(rng, 0, 65535);
    } while (job.rnti[0] == sent || job.rnti[1] == sent);
    for (i = 0; i < a; i++) payload[i] = gal_rng_next(rng) & 1;
    gal_encode(&code, payload, sent, coded);
    for (i = 0; i < e; i++) llr[i] = (int8_t)(coded[i] ? -20 : 20);
    if (gal_decode(&job, llr, &result) == 1) {
      hits++;
      CHECK(u_consistent(&code, &result, job.rnti[result.rnti_index]),
            "wrong rnti frame %d false alarm is not a codeword", frame);
      CHECK(result.abs_metric > 0, "wrong rnti frame %d metric 0", frame);
    }
    early += result.early_end == 1;
  }
  printf("wrong rnti: %d of %d decodes ended early on flags, %d false "
         "alarms\n",
         early, frames, hits);
}

static void check_invalid(void) {
  gal_job_t job;
  gal_result_t result;
  int8_t llr[GAL_E_MAX];
  memset(llr, 0, sizeof(llr));
  memset(&job, 0, sizeof(job));
  job.list_size = 8;
  job.rnti_count = 1;
  job.class_mask = GAL_CLASS_MASK_BUILD;
  job.a = 0;
  job.e = 100;
  CHECK(gal_decode(&job, llr, &result) == -1, "a=0 accepted");
  job.a = 141;
  job.e = 1000;
  CHECK(gal_decode(&job, llr, &result) == -1, "a=141 accepted");
  job.a = 40;
  job.e = 63;
  CHECK(gal_decode(&job, llr, &result) == -1, "e<k accepted");
  job.e = 8193;
  CHECK(gal_decode(&job, llr, &result) == -1, "e>8192 accepted");
  job.e = 64;
  job.list_size = 3;
  CHECK(gal_decode(&job, llr, &result) == -1, "list 3 accepted");
  job.list_size = 8;
  job.rnti_count = 5;
  CHECK(gal_decode(&job, llr, &result) == -1, "five rntis accepted");
  job.rnti_count = 1;
  CHECK(gal_decode(&job, llr, &result) >= 0, "erased frame rejected");
}

/* results that must agree between two decodes of one frame */
static int same_result(const gal_result_t *x, const gal_result_t *y, int a) {
  return x->status == y->status && x->early_end == y->early_end &&
         x->nodes == y->nodes && x->decided == y->decided &&
         x->list_steps == y->list_steps && x->abs_metric == y->abs_metric &&
         x->rnti_index == y->rnti_index &&
         memcmp(x->payload, y->payload, (size_t)a) == 0;
}

/*
 * Each mode takes its own half of the threshold field. A frame counts as
 * telling the halves apart when the two thetas alone give different ends.
 */
static void check_threshold_halves(gal_rng_t *rng, int frames) {
  static const uint32_t thetas[2][2] = {{0x6000u, 0x2000u}, {0x2400u, 0x7000u}};
  int apart[3] = {0, 0, 0}, frame;

  for (frame = 0; frame < frames; frame++) {
    int wanted = frame % 3, pair = (frame / 3) % 2, a, e, i;
    uint32_t repetition = thetas[pair][0], punctured = thetas[pair][1];
    uint32_t field = punctured << 16 | repetition, own, other;
    double sigma = 0.6 + 0.1 * gal_rng_range(rng, 0, 6);
    gal_job_t job;
    gal_result_t with_field, with_own, with_other, upper_only;
    gal_code_t code;
    uint8_t payload[GAL_A_MAX], coded[GAL_E_MAX];
    int8_t llr[GAL_E_MAX];

    do {
      a = gal_rng_range(rng, 12, 64);
      e = draw_e(rng, a + GAL_CRC_LEN, wanted);
    } while (e < 0);
    gal_code_build(a, e, &code);
    own = code.mode == GAL_RM_REPETITION ? repetition : punctured;
    other = code.mode == GAL_RM_REPETITION ? punctured : repetition;
    CHECK(gal_abandon_theta(field, code.mode) == own,
          "threshold 0x%08x mode %d gives theta 0x%04x", (unsigned)field,
          code.mode, (unsigned)gal_abandon_theta(field, code.mode));
    CHECK(gal_abandon_theta(repetition, code.mode) == repetition,
          "threshold 0x%08x mode %d ignores its zero upper half",
          (unsigned)repetition, code.mode);

    memset(&job, 0, sizeof(job));
    job.a = a;
    job.e = e;
    job.list_size = 8;
    job.rnti_count = 1;
    job.rnti[0] = (uint32_t)gal_rng_range(rng, 0, 65535);
    job.class_mask = GAL_CLASS_MASK_BUILD;
    for (i = 0; i < a; i++) payload[i] = gal_rng_next(rng) & 1;
    gal_encode(&code, payload, job.rnti[0], coded);
    for (i = 0; i < e; i++) {
      double signal = frame % 4 == 3 ? 0.0 : coded[i] ? -1.0 : 1.0;
      double value = floor(6.0 * (signal + sigma * gal_rng_gauss(rng)) / sigma + 0.5);
      llr[i] = (int8_t)(value > 31 ? 31 : value < -31 ? -31 : value);
    }

    job.abandon_threshold = field;
    gal_decode(&job, llr, &with_field);
    job.abandon_threshold = own;
    gal_decode(&job, llr, &with_own);
    job.abandon_threshold = other;
    gal_decode(&job, llr, &with_other);
    job.abandon_threshold = 0xffff0000u & field;
    gal_decode(&job, llr, &upper_only);
    CHECK(same_result(&with_field, &with_own, a),
          "frame %d a=%d e=%d mode %d: field 0x%08x decodes unlike theta 0x%04x",
          frame, a, e, code.mode, (unsigned)field, (unsigned)own);
    if (code.mode == GAL_RM_REPETITION)
      CHECK(upper_only.early_end != 2,
            "frame %d a=%d e=%d: a zero lower half abandons a repetition code",
            frame, a, e);
    else
      CHECK(same_result(&upper_only, &with_own, a),
            "frame %d a=%d e=%d mode %d: upper half alone decodes unlike theta 0x%04x",
            frame, a, e, code.mode, (unsigned)own);
    apart[code.mode] += with_own.early_end != with_other.early_end ||
                        with_own.status != with_other.status;
  }
  printf("threshold halves: %d, %d and %d frames of repetition, puncturing and "
         "shortening codes end apart under the two halves\n",
         apart[0], apart[1], apart[2]);
  for (frame = 0; frame < 3; frame++)
    CHECK(apart[frame] * 20 >= frames / 3,
          "mode %d: only %d frames tell the halves apart", frame, apart[frame]);
}

/* a root that is one node, and erased input */
static void check_corners(gal_rng_t *rng) {
  static const int lists[4] = {1, 2, 4, 8};
  static const uint32_t masks[2] = {GAL_CLASS_MASK_BUILD, GAL_CLASS_MASK_BASIC};
  static const int payloads[2] = {8, 7};
  int p, li, mi, i;

  for (p = 0; p < 2; p++)
    for (mi = 0; mi < 2; mi++)
      for (li = 0; li < 4; li++) {
        int a = payloads[p], e = 32;
        gal_code_t code;
        gal_job_t job;
        gal_result_t result;
        gal_node_rec_t records[GAL_N_MAX];
        uint8_t payload[GAL_A_MAX], coded[GAL_E_MAX];
        int8_t llr[GAL_E_MAX];
        int count, status, expect;
        gal_code_build(a, e, &code);
        count = gal_schedule_build(code.frozen, code.n_log2, masks[mi], records,
                                   GAL_N_MAX);
        if (p == 0)
          CHECK(count == 1 && records[0].node_class == GAL_NODE_RATE1,
                "a=8 e=32 root is not one RATE1 node");
        if (p == 1 && mi == 0)
          CHECK(count == 1 && records[0].node_class == GAL_NODE_SPC,
                "a=7 e=32 root is not one SPC node");
        memset(&job, 0, sizeof(job));
        job.a = a;
        job.e = e;
        job.list_size = lists[li];
        job.rnti_count = 1;
        job.rnti[0] = (uint32_t)gal_rng_range(rng, 0, 65535);
        job.class_mask = masks[mi];
        for (i = 0; i < a; i++) payload[i] = gal_rng_next(rng) & 1;
        gal_encode(&code, payload, job.rnti[0], coded);
        for (i = 0; i < e; i++) llr[i] = (int8_t)(coded[i] ? -5 : 5);
        llr[3] = (int8_t)(coded[3] ? 2 : -2);
        status = gal_decode(&job, llr, &result);
        if (p == 0 || mi == 0) {
          /* the wrong bit is the least reliable: one flip or Wagner fixes it */
          expect = p == 0 ? lists[li] > 1 : 1;
          CHECK(status == expect, "root node a=%d list %d mask 0x%03x status %d",
                a, lists[li], masks[mi], status);
        }
        if (status == 1)
          CHECK(memcmp(result.payload, payload, (size_t)a) == 0 &&
                    u_consistent(&code, &result, job.rnti[0]) &&
                    result.abs_metric == 2,
                "root node a=%d list %d payload or metric %d", a, lists[li],
                result.abs_metric);
      }

  /* erased frames: all metrics tie, and a hit must still be a codeword */
  for (i = 0; i < 200; i++) {
    int a = gal_rng_range(rng, 1, GAL_A_MAX);
    int e = gal_rng_range(rng, a + GAL_CRC_LEN, 2000);
    gal_code_t code;
    gal_job_t job;
    gal_result_t result;
    int8_t llr[GAL_E_MAX];
    int status;
    gal_code_build(a, e, &code);
    memset(&job, 0, sizeof(job));
    memset(llr, 0, sizeof(llr));
    job.a = a;
    job.e = e;
    job.list_size = 1 << gal_rng_range(rng, 0, 3);
    job.rnti_count = gal_rng_range(rng, 1, 4);
    job.rnti[0] = (uint32_t)gal_rng_range(rng, 0, 65535);
    job.class_mask = i & 1 ? GAL_CLASS_MASK_BASIC : GAL_CLASS_MASK_BUILD;
    status = gal_decode(&job, llr, &result);
    CHECK(status == 0 || status == 1, "erased frame a=%d e=%d status %d", a, e,
          status);
    if (status == 1)
      CHECK(u_consistent(&code, &result, job.rnti[result.rnti_index]) &&
                result.abs_metric == 0,
            "erased frame a=%d e=%d hit is not a codeword", a, e);
  }
  printf("corner cases: single-node roots at every L, erased frames\n");
}

static int root_metric(const int16_t *llr, const uint8_t *x, int n) {
  int i, metric = 0;
  for (i = 0; i < n; i++)
    if (x[i] != (llr[i] < 0)) metric += llr[i] < 0 ? -llr[i] : llr[i];
  return metric;
}

static void encode_u(const uint8_t *u, uint8_t *x, int n) {
  int half, block, i;
  memcpy(x, u, (size_t)n);
  for (half = 1; half < n; half <<= 1)
    for (block = 0; block < n; block += 2 * half)
      for (i = 0; i < half; i++) x[block + i] ^= x[block + i + half];
}

/*
 * Generic polar codes without CRC: the list-8 winner against exhaustive ML
 * under the same metric. Root LLRs stay within 3, so no f, g or metric
 * saturates and a path metric equals the root metric of its codeword.
 */
static void check_brute_force(gal_rng_t *rng, int n_log2, int k, int trials,
                              uint32_t class_mask) {
  static const int16_t reliability_16[16] = {0, 1, 2, 4, 8, 3, 5, 9,
                                             6, 10, 12, 7, 11, 13, 14, 15};
  int n = 1 << n_log2, trial, i, equal = 0, sent_ok = 0;
  uint8_t frozen[64], info[64];
  int info_count = 0;

  memset(frozen, 1, sizeof(frozen));
  if (n == 16) {
    for (i = 16 - k; i < 16; i++) frozen[reliability_16[i]] = 0;
  } else {
    gal_code_t code;
    /* the A = 1 code of N = 32 has K = 25; take its most reliable k */
    gal_code_build(1, 32, &code);
    for (i = code.k - k; i < code.k; i++) frozen[code.info_pos[i]] = 0;
  }
  for (i = 0; i < n; i++)
    if (!frozen[i]) info[info_count++] = (uint8_t)i;

  for (trial = 0; trial < trials; trial++) {
    uint8_t u[64], x[64], u_dec[64], x_dec[64], x_check[64];
    int16_t llr[64];
    int best = 1 << 30, metric, word;
    memset(u, 0, sizeof(u));
    for (i = 0; i < info_count; i++) u[info[i]] = gal_rng_next(rng) & 1;
    encode_u(u, x, n);
    for (i = 0; i < n; i++) {
      double value = (x[i] ? -1.0 : 1.0) + 0.9 * gal_rng_gauss(rng);
      int q = (int)(value * 1.5 + (value < 0 ? -0.5 : 0.5));
      llr[i] = (int16_t)(q > 3 ? 3 : q < -3 ? -3 : q);
    }
    for (word = 0; word < (1 << info_count); word++) {
      uint8_t uu[64], xx[64];
      memset(uu, 0, sizeof(uu));
      for (i = 0; i < info_count; i++) uu[info[i]] = (word >> i) & 1;
      encode_u(uu, xx, n);
      metric = root_metric(llr, xx, n);
      if (metric < best) best = metric;
    }
    metric = gal_decode_core(n_log2, frozen, llr, 8, class_mask, u_dec, x_dec);
    encode_u(u_dec, x_check, n);
    CHECK(memcmp(x_check, x_dec, (size_t)n) == 0, "n=%d re-encode", n);
    for (i = 0; i < n; i++)
      CHECK(!(frozen[i] && u_dec[i]), "n=%d frozen bit %d set", n, i);
    CHECK(metric == root_metric(llr, x_dec, n),
          "n=%d path metric %d root metric %d", n, metric,
          root_metric(llr, x_dec, n));
    CHECK(metric >= best, "n=%d metric %d below ML %d", n, metric, best);
    equal += metric == best;
    sent_ok += memcmp(x_dec, x, (size_t)n) == 0;
  }
  printf("brute force n=%d k=%d mask 0x%03x: list-8 winner is ML in %d of %d "
         "(%.1f%%), sent codeword in %d\n",
         n, k, class_mask, equal, trials, 100.0 * equal / trials, sent_ok);
  CHECK(equal * 10 >= trials * 9, "n=%d ML rate below 90%%", n);
}

/* N = 32 DCI with CRC: the hit against ML over every CRC-valid payload */
static void check_brute_force_crc(gal_rng_t *rng, int trials) {
  int trial, equal = 0, hits = 0, i;
  for (trial = 0; trial < trials; trial++) {
    int a = gal_rng_range(rng, 1, 7), word, best = 1 << 30;
    int e = gal_rng_range(rng, a + GAL_CRC_LEN, 32);
    int best_word = -1;
    gal_code_t code;
    gal_job_t job;
    gal_result_t result;
    uint8_t payload[GAL_A_MAX], coded[GAL_E_MAX];
    int8_t llr[GAL_E_MAX];
    int16_t root[GAL_N_MAX];

    gal_code_build(a, e, &code);
    memset(&job, 0, sizeof(job));
    job.a = a;
    job.e = e;
    job.list_size = 8;
    job.rnti_count = 1;
    job.rnti[0] = (uint32_t)gal_rng_range(rng, 0, 65535);
    job.class_mask = GAL_CLASS_MASK_BUILD;
    for (i = 0; i < a; i++) payload[i] = gal_rng_next(rng) & 1;
    gal_encode(&code, payload, job.rnti[0], coded);
    for (i = 0; i < e; i++) {
      double value = (coded[i] ? -1.0 : 1.0) + 0.6 * gal_rng_gauss(rng);
      int q = (int)(value * 1.5 + (value < 0 ? -0.5 : 0.5));
      llr[i] = (int8_t)(q > 3 ? 3 : q < -3 ? -3 : q);
    }
    gal_rate_recover(&code, llr, root);
    for (word = 0; word < (1 << a); word++) {
      uint8_t p[GAL_A_MAX], c[GAL_E_MAX];
      int metric = 0;
      for (i = 0; i < a; i++) p[i] = (word >> i) & 1;
      gal_encode(&code, p, job.rnti[0], c);
      for (i = 0; i < e; i++)
        if (c[i] != (llr[i] < 0)) metric += llr[i] < 0 ? -llr[i] : llr[i];
      if (metric < best) {
        best = metric;
        best_word = word;
      }
    }
    CHECK(code.n == 32, "crc brute force code is not N=32");
    if (gal_decode(&job, llr, &result) == 1) {
      int got = 0;
      hits++;
      for (i = 0; i < a; i++) got |= result.payload[i] << i;
      CHECK(result.abs_metric >= best, "crc brute force metric below ML");
      equal += got == best_word;
    }
  }
  printf("brute force n=32 with CRC: %d hits of %d trials, the hit equals the "
         "ML payload in %d of the hits (%.1f%%)\n",
         hits, trials, equal, hits ? 100.0 * equal / hits : 0.0);
  CHECK(hits * 2 >= trials, "crc brute force hit rate below 50%%");
  CHECK(equal * 10 >= hits * 9, "crc brute force ML rate below 90%% of hits");
}

int main(int argc, char **argv) {
  gal_rng_t rng;
  int frames = argc > 1 ? atoi(argv[1]) : 3000;
  rng.state = argc > 2 ? strtoull(argv[2], NULL, 0) : 1;

  check_crc_order();
  check_all_codes();
  check_crc_state(&rng);
  check_invalid();
  check_clean_frames(&rng, frames);
  check_wrong_rnti(&rng, 300);
  check_corners(&rng);
  check_threshold_halves(&rng, 600);
  check_brute_force(&rng, 4, 8, 2000, GAL_CLASS_MASK_BUILD);
  check_brute_force(&rng, 4, 8, 2000, GAL_CLASS_MASK_BASIC);
  check_brute_force(&rng, 5, 12, 1000, GAL_CLASS_MASK_BUILD);
  check_brute_force(&rng, 5, 12, 1000, GAL_CLASS_MASK_BASIC);
  check_brute_force_crc(&rng, 1000);

  if (failures) {
    printf("gal_model_selftest: %d failures\n", failures);
    return 1;
  }
  printf("gal_model_selftest: pass\n");
  return 0;
}
