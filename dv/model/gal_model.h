#ifndef GAL_MODEL_H
#define GAL_MODEL_H

#include <stdint.h>
#include <stdio.h>

#ifdef __cplusplus
extern "C" {
#endif

#define GAL_LOG_N_MIN 5
#define GAL_LOG_N_MAX 9
#define GAL_N_MAX (1 << GAL_LOG_N_MAX)
#define GAL_LIST_MAX 8
#define GAL_CAND_PER_PATH 4
#define GAL_A_MAX 140
#define GAL_CRC_LEN 24
#define GAL_K_MAX (GAL_A_MAX + GAL_CRC_LEN)
#define GAL_E_MAX 8192
#define GAL_RNTI_MAX 4
/* a layout build with smaller nodes passes its own size */
#ifndef GAL_NODE_MAX
#define GAL_NODE_MAX 32
#endif
#define GAL_LLR_MAX 127
#define GAL_CH_LLR_BITS 6
#define GAL_PM_MAX 4095
#define GAL_ACC_MAX ((1 << 20) - 1)
#define GAL_CYCLES_PER_STEP 6
#define GAL_FG_WIDTH 64
#define GAL_ABANDON_FRAC_BITS 16
#define GAL_ABANDON_DEFAULT 0x55005600u

/* uplink decoding of the base-station build */
#define GAL_TREE_LOG_N_MAX 10
#define GAL_TREE_N_MAX (1 << GAL_TREE_LOG_N_MAX)
#define GAL_UCI_A_MIN 12
#define GAL_UCI_A_MAX 1706
#define GAL_UCI_E_MAX (2 * GAL_E_MAX + 1)
#define GAL_UCI_SEGMENTS_MAX 2
#define GAL_UCI_PC_MAX 3

enum gal_rm_mode {
  GAL_RM_REPETITION = 0,
  GAL_RM_PUNCTURING = 1,
  GAL_RM_SHORTENING = 2
};

enum gal_node_class {
  GAL_NODE_RATE0 = 0,
  GAL_NODE_RATE1 = 1,
  GAL_NODE_REP = 2,
  GAL_NODE_SPC = 3,
  GAL_NODE_TYPE1 = 4,
  GAL_NODE_TYPE2 = 5,
  GAL_NODE_TYPE3 = 6,
  GAL_NODE_TYPE4 = 7,
  GAL_NODE_TYPE5 = 8,
  GAL_NODE_CLASSES = 9,
  GAL_NODE_PCHECK = 9 /* parity-check leaf, never matched by a pattern */
};

#define GAL_CLASS_MASK_BUILD 0x1ffu
#define GAL_CLASS_MASK_BASIC 0x003u

/* one hypothesis's code, built from (A, E) */
typedef struct {
  int a;
  int k;
  int e;
  int n_log2;
  int n;
  int mode;
  uint8_t frozen[GAL_N_MAX];
  int16_t info_pos[GAL_K_MAX];       /* ascending tree positions */
  int16_t info_rank[GAL_N_MAX];      /* k of c'_k at a position, -1 if frozen */
  int16_t interleave[GAL_K_MAX];     /* c'_k = c_{interleave[k]} */
  int16_t subblock[GAL_N_MAX];       /* y_m = d_{subblock[m]} */
} gal_code_t;

typedef struct {
  int level;
  int index;
  int node_class;
} gal_node_rec_t;

typedef struct {
  int a;
  int e;
  int list_size;
  int rnti_count;
  uint32_t rnti[GAL_RNTI_MAX];
  uint32_t class_mask;
  uint32_t abandon_threshold; /* descriptor field, one theta per mode */
  FILE *trace;                /* overrides GAL_MODEL_TRACE when set */
} gal_job_t;

typedef struct {
  int status; /* 1 hit, 0 no hit, -1 invalid job */
  int rnti_index;
  int abs_metric;
  uint8_t payload[GAL_A_MAX];
  int list_steps;
  int nodes;
  int cycles;
  int decided;      /* tree positions decided before the end */
  int early_end;    /* 1 all paths flagged, 2 abandoned */
  int node_count;   /* schedule length */
  int full_cycles;  /* cycle count of the whole schedule */
  int n;
  uint8_t u[GAL_N_MAX]; /* the winner's u vector */
} gal_result_t;

/* one segment's uplink code, TS 38.212 sections 5.3.1, 5.4.1 and 6.3.1 */
typedef struct {
  int a;        /* segment bits, the filler bit included */
  int crc_len;  /* 6 or 11 */
  int k;        /* a + crc_len */
  int pc_count;
  int pc_wm;
  int e;
  int n_log2;
  int n;
  int mode;
  uint8_t frozen[GAL_TREE_N_MAX];     /* 0 at a parity-check position */
  uint8_t parity[GAL_TREE_N_MAX];     /* 1 at a parity-check position */
  int16_t info_pos[GAL_TREE_N_MAX];   /* data positions, ascending */
  int16_t info_rank[GAL_TREE_N_MAX];  /* k of c_k at a data position, else -1 */
  int16_t identity[GAL_TREE_N_MAX];   /* no input interleaver */
  int16_t subblock[GAL_TREE_N_MAX];
} gal_uci_code_t;

/* a UCI_DECODE or ENCODE job split into segments */
typedef struct {
  int a;
  int e_uci;
  int segments;
  int filler;   /* 1 when segment 0 starts with the filler bit */
  int e;        /* E_r of each segment */
  gal_uci_code_t code;
} gal_uci_plan_t;

typedef struct {
  int a;
  int e_uci;
  int list_size;
  uint32_t class_mask;
  FILE *trace;
} gal_uci_job_t;

typedef struct {
  int status; /* 1 every segment passed, 0 a segment failed, -1 invalid job */
  int segments;
  int segment_status[GAL_UCI_SEGMENTS_MAX];
  int abs_metric[GAL_UCI_SEGMENTS_MAX];
  int early_end[GAL_UCI_SEGMENTS_MAX];
  int list_steps;
  int nodes;
  uint8_t payload[GAL_UCI_A_MAX];
} gal_uci_result_t;

/* code construction, TS 38.212 */
int gal_code_build(int a, int e, gal_code_t *code);
int gal_schedule_build(const uint8_t *frozen, int n_log2, uint32_t class_mask,
                       gal_node_rec_t *records, int max);
int gal_node_steps(int node_class, int level, int list_size);
int gal_schedule_cycles(const gal_node_rec_t *records, int count, int n_log2,
                        int list_size, int *steps);

/* CRC24C */
uint32_t gal_crc24c_column(int power);
uint32_t gal_crc_init_state(int a);
void gal_crc_attach(const uint8_t *payload, int a, uint32_t rnti, uint8_t *c);

/* encoding of a DCI, for tests and error-rate runs */
int gal_encode(const gal_code_t *code, const uint8_t *payload, uint32_t rnti,
               uint8_t *coded /* E bits */);

/* rate recovery into tree order */
void gal_rate_recover(const gal_code_t *code, const int8_t *channel_llr,
                      int16_t *root_llr);

/* theta of a code from the threshold field: bits 31:16 for E < N when not 0 */
uint32_t gal_abandon_theta(uint32_t threshold, int mode);

/* bit-true list decoder */
int gal_decode(const gal_job_t *job, const int8_t *channel_llr,
               gal_result_t *result);

/*
 * The decoder core on any frozen set, without CRC. Used by the brute-force
 * checks. Returns the winner's absolute metric and its u and x vectors.
 */
int gal_decode_core(int n_log2, const uint8_t *frozen, const int16_t *root_llr,
                    int list_size, uint32_t class_mask, uint8_t *u_out,
                    uint8_t *x_out);

/* node list decoders on one path, for the node checks */
typedef struct {
  uint32_t x;
  int metric;
} gal_node_cand_t;

int gal_node_decode_single(int node_class, int level, const int16_t *llr,
                           int list_size, gal_node_cand_t *survivors);
int gal_node_class_match(int node_class, int level, uint32_t info_mask);
uint32_t gal_polar_transform(uint32_t v, int size);

/* uplink construction, encoding and decoding */
int gal_uci_plan(int a, int e_uci, gal_uci_plan_t *plan);
int gal_uci_code_build(int a, int crc_len, int pc_count, int e,
                       gal_uci_code_t *code);
int gal_schedule_build_pc(const uint8_t *frozen, const uint8_t *parity,
                          int n_log2, uint32_t class_mask,
                          gal_node_rec_t *records, int max);
int gal_uci_interleave_order(int e, int16_t *order /* f_j = e_order[j] */);
int gal_uci_encode(const uint8_t *payload, int a, int e_uci,
                   uint8_t *coded /* E_UCI bits */);
int gal_uci_segment_encode(const gal_uci_code_t *code, const uint8_t *bits,
                           uint8_t *coded /* E_r bits, interleaved */);
void gal_uci_rate_recover(const gal_uci_code_t *code, const int8_t *received,
                          int16_t *root_llr);
int gal_uci_decode(const gal_uci_job_t *job, const int8_t *channel_llr,
                   gal_uci_result_t *result);
int gal_decode_core_pc(int n_log2, const uint8_t *frozen,
                       const uint8_t *parity, const int16_t *root_llr,
                       int list_size, uint32_t class_mask, uint8_t *u_out,
                       uint8_t *x_out);

/* floating-point CRC-aided list decoder */
int gal_float_decode(const gal_code_t *code, const double *channel_llr,
                     int list_size, int rnti_count, const uint32_t *rnti,
                     int *rnti_index, uint8_t *payload);
int gal_float_uci_decode(const gal_uci_code_t *code, const double *received,
                         int list_size, uint8_t *bits /* the segment's a */);

/* plain C forms of the DPI functions */
int gal_model_code_params(int a, int e, int *n_log2, int *mode);
int gal_model_schedule(int a, int e, int class_mask, int *records, int max);
int gal_model_frozen(int a, int e, unsigned char *frozen);
int gal_model_uci_code(int a, int e_uci, int *n_log2, int *mode,
                       unsigned char *frozen, unsigned char *parity);

#ifdef __cplusplus
}
#endif

#endif
