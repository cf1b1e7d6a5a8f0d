#include <string.h>

#include "gal_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

int gal_model_decode(int a, int e, int list_size, int rnti_count, int rnti0,
                     int rnti1, int rnti2, int rnti3, int class_mask,
                     int threshold, const char *llr, int *rnti_index,
                     int *abs_metric, svBitVecVal *payload, int *list_steps,
                     int *nodes, int *decided, int *early_end);
int gal_model_uci_decode(int a, int e_uci, int list_size, int class_mask,
                         const char *llr, svBitVecVal *payload,
                         int *segment_pass, int *metric0, int *metric1,
                         int *list_steps, int *nodes);

#ifdef __cplusplus
}
#endif

int gal_model_decode(int a, int e, int list_size, int rnti_count, int rnti0,
                     int rnti1, int rnti2, int rnti3, int class_mask,
                     int threshold, const char *llr, int *rnti_index,
                     int *abs_metric, svBitVecVal *payload, int *list_steps,
                     int *nodes, int *decided, int *early_end) {
  gal_job_t job;
  gal_result_t result;
  int8_t channel[GAL_E_MAX];
  int i, count;

  memset(&job, 0, sizeof(job));
  job.a = a;
  job.e = e;
  job.list_size = list_size;
  job.rnti_count = rnti_count;
  job.rnti[0] = (uint32_t)rnti0;
  job.rnti[1] = (uint32_t)rnti1;
  job.rnti[2] = (uint32_t)rnti2;
  job.rnti[3] = (uint32_t)rnti3;
  job.class_mask = (uint32_t)class_mask;
  job.abandon_threshold = (uint32_t)threshold;

  /* six-bit two's complement in the low bits of each byte */
  count = e > 0 && e <= GAL_E_MAX ? e : 0;
  for (i = 0; i < count; i++) {
    int value = llr[i] & 0x3f;
    channel[i] = (int8_t)(value >= 32 ? value - 64 : value);
  }

  gal_decode(&job, channel, &result);
  for (i = 0; i < 5; i++) payload[i] = 0;
  if (result.status == 1)
    for (i = 0; i < a; i++)
      payload[i / 32] |= (svBitVecVal)result.payload[i] << (i % 32);
  *rnti_index = result.rnti_index;
  *abs_metric = result.abs_metric;
  *list_steps = result.list_steps;
  *nodes = result.nodes;
  *decided = result.decided;
  *early_end = result.early_end;
  return result.status;
}

int gal_model_uci_decode(int a, int e_uci, int list_size, int class_mask,
                         const char *llr, svBitVecVal *payload,
                         int *segment_pass, int *metric0, int *metric1,
                         int *list_steps, int *nodes) {
  int8_t channel[GAL_UCI_E_MAX];
  gal_uci_job_t job;
  gal_uci_result_t result;
  int i, count;

  memset(&job, 0, sizeof(job));
  job.a = a;
  job.e_uci = e_uci;
  job.list_size = list_size;
  job.class_mask = (uint32_t)class_mask;

  count = e_uci > 0 && e_uci <= GAL_UCI_E_MAX ? e_uci : 0;
  for (i = 0; i < count; i++) {
    int value = llr[i] & 0x3f;
    channel[i] = (int8_t)(value >= 32 ? value - 64 : value);
  }

  gal_uci_decode(&job, channel, &result);
  for (i = 0; i < (GAL_UCI_A_MAX + 31) / 32; i++) payload[i] = 0;
  if (result.status == 1)
    for (i = 0; i < a; i++)
      payload[i / 32] |= (svBitVecVal)result.payload[i] << (i % 32);
  *segment_pass = result.segment_status[0] | result.segment_status[1] << 1;
  *metric0 = result.segments > 0 ? result.abs_metric[0] : -1;
  *metric1 = result.segments > 1 ? result.abs_metric[1] : -1;
  *list_steps = result.list_steps;
  *nodes = result.nodes;
  return result.status;
}
