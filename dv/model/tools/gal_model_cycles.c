#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gal_model.h"

static const char *class_names[GAL_NODE_CLASSES] = {
    "RATE0", "RATE1", "REP", "SPC", "TYPE1", "TYPE2", "TYPE3", "TYPE4", "TYPE5"};

#define BENCHMARK_CYCLES 1300
#define SURVEY_E_MAX 1024
#define SURVEY_LEVELS 6

static int report(int a, int e, int list_size, uint32_t mask, int verbose,
                  int *cycles_out) {
  gal_code_t code;
  gal_node_rec_t records[GAL_N_MAX];
  int count, steps, cycles, i, per_class[GAL_NODE_CLASSES];
  int class_steps[GAL_NODE_CLASSES];

  if (gal_code_build(a, e, &code) != 0) {
    printf("invalid code a=%d e=%d\n", a, e);
    return 1;
  }
  count = gal_schedule_build(code.frozen, code.n_log2, mask, records,
                             GAL_N_MAX);
  cycles = gal_schedule_cycles(records, count, code.n_log2, list_size, &steps);
  memset(per_class, 0, sizeof(per_class));
  memset(class_steps, 0, sizeof(class_steps));
  for (i = 0; i < count; i++) {
    int node_steps = gal_node_steps(records[i].node_class, records[i].level,
                                    list_size);
    per_class[records[i].node_class]++;
    class_steps[records[i].node_class] += node_steps;
    if (verbose)
      printf("  %3d level %d index %3d %-5s steps %d\n", i, records[i].level,
             records[i].index, class_names[records[i].node_class], node_steps);
  }
  printf("a=%d k=%d e=%d n=%d mode=%d list=%d mask=0x%03x: nodes %d, list "
         "steps %d, cycles %d (class nodes/steps:",
         a, code.k, e, code.n, code.mode, list_size, mask, count, steps,
         cycles);
  for (i = 0; i < GAL_NODE_CLASSES; i++)
    if (per_class[i])
      printf(" %s %d/%d", class_names[i], per_class[i], class_steps[i]);
  printf(" )\n");
  if (cycles_out) *cycles_out = cycles;
  return 0;
}

/*
 * Every DECODE descriptor: A from 1 to 140 and E from K to 1,024. A larger E
 * gives the same N and frozen set as E = 1,024, because n1 is then above nmax
 * and the code is in repetition mode with no pre-frozen index.
 */
static int survey(uint32_t mask) {
  static long cells[GAL_NODE_CLASSES][SURVEY_LEVELS];
  static int example[GAL_NODE_CLASSES][SURVEY_LEVELS][2];
  gal_code_t code;
  gal_node_rec_t records[GAL_N_MAX];
  long codes = 0, roots = 0;
  int a, e, c, t, missing = 0;

  for (a = 1; a <= GAL_A_MAX; a++) {
    for (e = a + GAL_CRC_LEN; e <= SURVEY_E_MAX; e++) {
      int count, i;
      if (gal_code_build(a, e, &code) != 0) continue;
      codes++;
      count = gal_schedule_build(code.frozen, code.n_log2, mask, records,
                                 GAL_N_MAX);
      if (count == 1) {
        roots++;
        printf("survey root node: a=%d e=%d n=%d mode=%d class %s\n", a, e,
               code.n, code.mode, class_names[records[0].node_class]);
      }
      for (i = 0; i < count; i++) {
        int level = records[i].level;
        c = records[i].node_class;
        if (level >= SURVEY_LEVELS) continue;
        if (cells[c][level]++ == 0) {
          example[c][level][0] = a;
          example[c][level][1] = e;
        }
      }
    }
  }
  printf("survey mask=0x%03x: %ld codes, %ld with a one-node schedule\n", mask,
         codes, roots);
  printf("survey nodes per class and size (first descriptor a/e):\n");
  for (c = 0; c < GAL_NODE_CLASSES; c++) {
    printf("  %-5s", class_names[c]);
    for (t = 0; t < SURVEY_LEVELS; t++) {
      if (cells[c][t])
        printf(" %2d:%ld(%d/%d)", 1 << t, cells[c][t], example[c][t][0],
               example[c][t][1]);
      else
        printf(" %2d:0", 1 << t);
    }
    printf("\n");
  }

  /* the engine testbench expects every class at sizes 8 to 32 */
  for (c = 0; c < GAL_NODE_CLASSES; c++)
    for (t = 3; t < SURVEY_LEVELS; t++)
      if (!cells[c][t]) {
        printf("survey: class %s of size %d is never emitted\n", class_names[c],
               1 << t);
        missing++;
      }
  return missing ? 1 : 0;
}

int main(int argc, char **argv) {
  int verbose = argc > 1 && strcmp(argv[1], "-v") == 0;
  int first = verbose ? 2 : 1;
  int build = 0, basic = 0;
  if (argc - first >= 1 && strcmp(argv[first], "--survey") == 0)
    return survey(GAL_CLASS_MASK_BUILD);
  if (argc - first >= 4)
    return report(atoi(argv[first]), atoi(argv[first + 1]),
                  atoi(argv[first + 2]),
                  (uint32_t)strtoul(argv[first + 3], NULL, 0), verbose, NULL);

  /* benchmark code against the decode target */
  if (report(40, 432, 8, GAL_CLASS_MASK_BUILD, verbose, &build)) return 1;
  if (report(40, 432, 8, GAL_CLASS_MASK_BASIC, verbose, &basic)) return 1;
  printf("benchmark decode: %d cycles (this build), %d (basic class set), "
         "target at most %d: %s\n",
         build, basic, BENCHMARK_CYCLES,
         build <= BENCHMARK_CYCLES ? "met" : "MISSED");
  return build <= BENCHMARK_CYCLES ? 0 : 1;
}
