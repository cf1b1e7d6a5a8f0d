#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "gal_model.h"

/*
 * Floating-point CRC-aided list decoder for the error-rate comparison. It
 * decodes bit by bit with the exact f function and the exact path metric
 * ln(1 + exp(-(1 - 2u) llr)), and checks the whole CRC at the end.
 */

#define FLOAT_SHORTENED 1.0e4

typedef struct {
  double pm;
  uint32_t pc_register;
  double alpha[GAL_TREE_N_MAX];
  uint8_t beta[GAL_TREE_LOG_N_MAX + 1][GAL_TREE_N_MAX];
  uint8_t u[GAL_TREE_N_MAX];
} float_path_t;

typedef struct {
  int n_log2;
  int list_size;
  const uint8_t *frozen;
  const uint8_t *parity;
  const double *root;
  float_path_t *paths[GAL_LIST_MAX];
  float_path_t *spare[GAL_LIST_MAX];
  int count;
} float_decoder_t;

static double exact_f(double a, double b) {
  double sign = ((a < 0) != (b < 0)) ? -1.0 : 1.0;
  double magnitude = fmin(fabs(a), fabs(b));
  return sign * magnitude + log1p(exp(-fabs(a + b))) - log1p(exp(-fabs(a - b)));
}

static double metric_term(double llr, int bit) {
  double x = bit ? llr : -llr;
  return x > 0 ? x + log1p(exp(-x)) : log1p(exp(x));
}

static const double *float_llr(float_decoder_t *dec, float_path_t *path,
                               int level) {
  return level == dec->n_log2 ? dec->root : path->alpha + (1 << level);
}

static void float_descend(float_decoder_t *dec, float_path_t *path, int leaf) {
  int top = leaf == 0 ? dec->n_log2 : 0, l, k;
  if (leaf) {
    int value = leaf;
    while (!(value & 1)) {
      value >>= 1;
      top++;
    }
    top++;
  }
  for (l = top - 1; l >= 0; l--) {
    const double *parent = float_llr(dec, path, l + 1);
    double *child = path->alpha + (1 << l);
    int half = 1 << l;
    if ((leaf >> l) & 1) {
      const uint8_t *left = &path->beta[l][leaf - half];
      for (k = 0; k < half; k++)
        child[k] = left[k] ? parent[k + half] - parent[k]
                           : parent[k + half] + parent[k];
    } else {
      for (k = 0; k < half; k++) child[k] = exact_f(parent[k], parent[k + half]);
    }
  }
}

/* parity-check register after a leaf, TS 38.212 section 5.3.1.2 */
static uint32_t float_rotate(uint32_t reg) {
  return (reg >> 1) | ((reg & 1u) << 4);
}

static void float_finish(float_decoder_t *dec, float_path_t *path, int leaf,
                         int bit) {
  int l = 0, base = leaf, k;
  path->pc_register = float_rotate(path->pc_register);
  if (!dec->frozen[leaf] && !(dec->parity && dec->parity[leaf]))
    path->pc_register ^= (uint32_t)bit;
  path->u[leaf] = (uint8_t)bit;
  path->beta[0][leaf] = (uint8_t)bit;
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
}

typedef struct {
  double pm;
  int path;
  int bit;
} float_cand_t;

static int float_cand_less(const void *pa, const void *pb) {
  const float_cand_t *a = (const float_cand_t *)pa;
  const float_cand_t *b = (const float_cand_t *)pb;
  if (a->pm != b->pm) return a->pm < b->pm ? -1 : 1;
  return (2 * a->path + a->bit) - (2 * b->path + b->bit);
}

static int float_crc_check(const gal_code_t *code, const uint8_t *u,
                           uint32_t rnti, uint8_t *payload) {
  uint8_t c[GAL_K_MAX], expect[GAL_K_MAX];
  int i;
  for (i = 0; i < code->k; i++) c[code->interleave[i]] = u[code->info_pos[i]];
  gal_crc_attach(c, code->a, rnti, expect);
  if (memcmp(c, expect, (size_t)code->k) != 0) return 0;
  memcpy(payload, c, (size_t)code->a);
  return 1;
}

/* list decoding of the whole tree; leaves the paths in dec */
static int float_run(float_decoder_t *dec, float_path_t *storage, int n) {
  int i, leaf, s;

  for (s = 0; s < GAL_LIST_MAX; s++) {
    dec->paths[s] = &storage[s];
    dec->spare[s] = &storage[GAL_LIST_MAX + s];
  }
  dec->count = 1;

  for (leaf = 0; leaf < n; leaf++) {
    for (s = 0; s < dec->count; s++) float_descend(dec, dec->paths[s], leaf);
    if (dec->frozen[leaf] || (dec->parity && dec->parity[leaf])) {
      for (s = 0; s < dec->count; s++) {
        float_path_t *path = dec->paths[s];
        int bit = dec->frozen[leaf]
                      ? 0
                      : (int)(float_rotate(path->pc_register) & 1u);
        path->pm += metric_term(path->alpha[1], bit);
        float_finish(dec, path, leaf, bit);
      }
    } else {
      float_cand_t cands[2 * GAL_LIST_MAX];
      float_path_t *next[GAL_LIST_MAX];
      int count = 0, keep;
      for (s = 0; s < dec->count; s++) {
        int bit;
        for (bit = 0; bit < 2; bit++) {
          cands[count].pm =
              dec->paths[s]->pm + metric_term(dec->paths[s]->alpha[1], bit);
          cands[count].path = s;
          cands[count].bit = bit;
          count++;
        }
      }
      qsort(cands, (size_t)count, sizeof(float_cand_t), float_cand_less);
      keep = count < dec->list_size ? count : dec->list_size;
      for (i = 0; i < keep; i++) {
        float_path_t *target = dec->spare[i];
        memcpy(target, dec->paths[cands[i].path], sizeof(float_path_t));
        target->pm = cands[i].pm;
        float_finish(dec, target, leaf, cands[i].bit);
        next[i] = target;
      }
      for (i = 0; i < keep; i++) {
        dec->spare[i] = dec->paths[i];
        dec->paths[i] = next[i];
      }
      dec->count = keep;
    }
  }
  return dec->count;
}

/* path numbers by ascending metric */
static void float_order(const float_decoder_t *dec, int *order) {
  int s;
  for (s = 0; s < dec->count; s++) order[s] = s;
  for (s = 1; s < dec->count; s++) {
    int key = order[s], j = s - 1;
    while (j >= 0 && dec->paths[order[j]]->pm > dec->paths[key]->pm) {
      order[j + 1] = order[j];
      j--;
    }
    order[j + 1] = key;
  }
}

/* rate recovery of e channel LLRs into the root LLRs of a code of n positions */
static void float_recover(int mode, int n, int e, const int16_t *subblock,
                          const double *channel, double *y, double *root) {
  int i, m;

  for (m = 0; m < n; m++) y[m] = 0.0;
  if (mode == GAL_RM_REPETITION) {
    for (i = 0; i < e; i++) y[i % n] += channel[i];
  } else if (mode == GAL_RM_PUNCTURING) {
    for (i = 0; i < e; i++) y[i + n - e] = channel[i];
  } else {
    for (i = 0; i < e; i++) y[i] = channel[i];
    for (m = e; m < n; m++) y[m] = FLOAT_SHORTENED;
  }
  for (m = 0; m < n; m++) root[subblock[m]] = y[m];
}

int gal_float_decode(const gal_code_t *code, const double *channel_llr,
                     int list_size, int rnti_count, const uint32_t *rnti,
                     int *rnti_index, uint8_t *payload) {
  double y[GAL_N_MAX], root[GAL_N_MAX];
  float_decoder_t dec;
  float_path_t *storage;
  int n = code->n, e = code->e, s, r;
  int order[GAL_LIST_MAX];

  float_recover(code->mode, n, e, code->subblock, channel_llr, y, root);

  storage = (float_path_t *)calloc(2 * GAL_LIST_MAX, sizeof(float_path_t));
  if (!storage) return -1;
  dec.n_log2 = code->n_log2;
  dec.list_size = list_size;
  dec.frozen = code->frozen;
  dec.parity = NULL;
  dec.root = root;
  float_run(&dec, storage, n);

  /* CRC-aided choice: the best path that passes for some RNTI */
  float_order(&dec, order);
  *rnti_index = -1;
  for (s = 0; s < dec.count && *rnti_index < 0; s++)
    for (r = 0; r < rnti_count; r++)
      if (float_crc_check(code, dec.paths[order[s]]->u, rnti[r], payload)) {
        *rnti_index = r;
        break;
      }
  free(storage);
  return *rnti_index >= 0;
}

/* one uplink segment: deinterleave, recover, decode, CRC at the end */
int gal_float_uci_decode(const gal_uci_code_t *code, const double *received,
                         int list_size, uint8_t *bits) {
  double channel[GAL_E_MAX], y[GAL_TREE_N_MAX], root[GAL_TREE_N_MAX];
  int16_t order_e[GAL_E_MAX];
  int order[GAL_LIST_MAX];
  float_decoder_t dec;
  float_path_t *storage;
  int n = code->n, e = code->e, i, s, found = 0;

  gal_uci_interleave_order(e, order_e);
  for (i = 0; i < e; i++) channel[order_e[i]] = received[i];
  float_recover(code->mode, n, e, code->subblock, channel, y, root);

  storage = (float_path_t *)calloc(2 * GAL_LIST_MAX, sizeof(float_path_t));
  if (!storage) return -1;
  dec.n_log2 = code->n_log2;
  dec.list_size = list_size;
  dec.frozen = code->frozen;
  dec.parity = code->parity;
  dec.root = root;
  float_run(&dec, storage, n);

  float_order(&dec, order);
  for (s = 0; s < dec.count && !found; s++) {
    const uint8_t *u = dec.paths[order[s]]->u;
    uint8_t c[GAL_TREE_N_MAX];
    uint32_t state = 0, check = 0, poly = code->crc_len == 6 ? 0x61u : 0xe21u;
    for (i = 0; i < code->k; i++) c[i] = u[code->info_pos[i]];
    for (i = 0; i < code->k; i++) {
      uint32_t top = (state >> (code->crc_len - 1)) & 1u;
      state = ((state << 1) | c[i]) & ((1u << code->crc_len) - 1);
      if (top) state ^= poly & ((1u << code->crc_len) - 1);
    }
    check = state;
    if (!check) {
      memcpy(bits, c, (size_t)code->a);
      found = 1;
    }
  }
  free(storage);
  return found;
}
