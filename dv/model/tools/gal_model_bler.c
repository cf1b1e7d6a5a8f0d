#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "gal_model.h"
#include "gal_model_rng.h"

#define SNR_POINTS_MAX 64
#define TARGET_BLER 0.01
#define TARGET_GAP_DB 0.25
#define TARGET_NOISE_TIME 0.45

typedef struct {
  int a;
  int e;
  int list_size;
  int frames;
  unsigned long long seed;
  double snr_start;
  double snr_stop;
  double snr_step;
  double scale;
  uint32_t class_mask;
  uint32_t abandon;
  int noise;
  int run_float;
  int uci;
} options_t;

/* q = round(scale * r / sigma): scale LSBs per noise standard deviation */
static int quantize(double r_over_sigma, double scale) {
  double value = floor(r_over_sigma * scale + 0.5);
  if (value > 31) value = 31;
  if (value < -31) value = -31;
  return (int)value;
}

static int parse(int argc, char **argv, options_t *opt) {
  int i;
  opt->a = 40;
  opt->e = 432;
  opt->list_size = 8;
  opt->frames = 20000;
  opt->seed = 1;
  opt->snr_start = -4.0;
  opt->snr_stop = 0.0;
  opt->snr_step = 0.25;
  opt->scale = 6.0;
  opt->class_mask = GAL_CLASS_MASK_BUILD;
  opt->abandon = GAL_ABANDON_DEFAULT;
  opt->noise = 0;
  opt->run_float = 1;
  opt->uci = 0;
  for (i = 1; i < argc; i++) {
    const char *arg = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!strcmp(arg, "--noise")) {
      opt->noise = 1;
      continue;
    }
    if (!strcmp(arg, "--no-float")) {
      opt->run_float = 0;
      continue;
    }
    if (!strcmp(arg, "--uci")) {
      opt->uci = 1;
      continue;
    }
    if (!value) return -1;
    if (!strcmp(arg, "--a"))
      opt->a = atoi(value);
    else if (!strcmp(arg, "--e"))
      opt->e = atoi(value);
    else if (!strcmp(arg, "--list"))
      opt->list_size = atoi(value);
    else if (!strcmp(arg, "--frames"))
      opt->frames = atoi(value);
    else if (!strcmp(arg, "--seed"))
      opt->seed = strtoull(value, NULL, 0);
    else if (!strcmp(arg, "--snr")) {
      if (sscanf(value, "%lf:%lf:%lf", &opt->snr_start, &opt->snr_stop,
                 &opt->snr_step) != 3)
        return -1;
    } else if (!strcmp(arg, "--scale"))
      opt->scale = atof(value);
    else if (!strcmp(arg, "--class-mask"))
      opt->class_mask = (uint32_t)strtoul(value, NULL, 0);
    else if (!strcmp(arg, "--abandon"))
      opt->abandon = (uint32_t)strtoul(value, NULL, 0);
    else
      return -1;
    i++;
  }
  return 0;
}

/* SNR where the error rate crosses the target, log-linear between points */
static int crossing(const double *snr, const double *rate, int count,
                    double *result) {
  int i;
  for (i = 0; i + 1 < count; i++) {
    if (rate[i] >= TARGET_BLER && rate[i + 1] < TARGET_BLER && rate[i + 1] > 0) {
      double l0 = log10(rate[i]), l1 = log10(rate[i + 1]);
      *result = snr[i] + (snr[i + 1] - snr[i]) * (log10(TARGET_BLER) - l0) /
                             (l1 - l0);
      return 0;
    }
  }
  return -1;
}

static int report_gap(const options_t *opt, const double *snr,
                      const double *rate_bit, const double *rate_float,
                      int points) {
  double cross_bit = 0, cross_float = 0;
  int have_bit, have_float;

  have_bit = crossing(snr, rate_bit, points, &cross_bit) == 0;
  have_float = opt->run_float && crossing(snr, rate_float, points, &cross_float) == 0;
  if (have_bit)
    printf("bit-true: 1%% BLER at %.3f dB\n", cross_bit);
  else
    printf("bit-true: 1%% BLER not bracketed by the SNR range\n");
  if (!opt->run_float) return have_bit ? 0 : 1;
  if (have_float)
    printf("float CA-SCL L=8: 1%% BLER at %.3f dB\n", cross_float);
  else
    printf("float CA-SCL L=8: 1%% BLER not bracketed by the SNR range\n");
  if (!have_bit || !have_float) return 1;
  printf("gap %.3f dB, target within %.2f dB: %s\n", cross_bit - cross_float,
         TARGET_GAP_DB, cross_bit - cross_float <= TARGET_GAP_DB ? "met" : "MISSED");
  return cross_bit - cross_float <= TARGET_GAP_DB ? 0 : 1;
}

/* UCI jobs: the whole job against the float reference segment by segment */
static int run_uci(const options_t *opt) {
  static uint8_t payload[GAL_UCI_A_MAX], coded[GAL_UCI_E_MAX];
  static int8_t llr[GAL_UCI_E_MAX];
  static double soft[GAL_UCI_E_MAX];
  double snr[SNR_POINTS_MAX], rate_bit[SNR_POINTS_MAX],
      rate_float[SNR_POINTS_MAX];
  gal_uci_plan_t plan;
  gal_rng_t rng;
  int points = 0, frame, i, r;
  double x;

  if (gal_uci_plan(opt->a, opt->e, &plan) != 0) {
    fprintf(stderr, "invalid uci job a=%d e_uci=%d\n", opt->a, opt->e);
    return 2;
  }
  printf("uci a=%d e_uci=%d segments %d k=%d e_r=%d n=%d mode=%d n_pc=%d "
         "n_pc_wm=%d, list %d, class mask 0x%03x, BPSK AWGN, snr is Es/N0, "
         "channel llr = clamp(round(%.3f * r / sigma), -31, 31)\n",
         opt->a, opt->e, plan.segments, plan.code.k, plan.e, plan.code.n,
         plan.code.mode, plan.code.pc_count, plan.code.pc_wm, opt->list_size,
         opt->class_mask, opt->scale);

  rng.state = opt->seed;
  for (x = opt->snr_start; x <= opt->snr_stop + 1e-9 && points < SNR_POINTS_MAX;
       x += opt->snr_step) {
    double sigma = sqrt(1.0 / (2.0 * pow(10.0, x / 10.0)));
    int errors_bit = 0, errors_float = 0, undetected = 0;
    for (frame = 0; frame < opt->frames; frame++) {
      gal_uci_job_t job;
      gal_uci_result_t result;
      int start = 0, float_ok = 1;

      memset(&job, 0, sizeof(job));
      job.a = opt->a;
      job.e_uci = opt->e;
      job.list_size = opt->list_size;
      job.class_mask = opt->class_mask;
      for (i = 0; i < opt->a; i++) payload[i] = gal_rng_next(&rng) & 1;
      gal_uci_encode(payload, opt->a, opt->e, coded);
      for (i = 0; i < opt->e; i++) {
        double value = (coded[i] ? -1.0 : 1.0) + sigma * gal_rng_gauss(&rng);
        soft[i] = 2.0 * value / (sigma * sigma);
        llr[i] = (int8_t)quantize(value / sigma, opt->scale);
      }
      if (gal_uci_decode(&job, llr, &result) != 1) {
        errors_bit++;
      } else if (memcmp(result.payload, payload, (size_t)opt->a) != 0) {
        errors_bit++;
        undetected++;
      }

      if (!opt->run_float) continue;
      for (r = 0; r < plan.segments && float_ok; r++) {
        uint8_t bits[GAL_TREE_N_MAX];
        int head = r == 0 && plan.filler;
        float_ok = gal_float_uci_decode(&plan.code, soft + r * plan.e, 8,
                                        bits) == 1 &&
                   (!head || bits[0] == 0) &&
                   memcmp(bits + head, payload + start,
                          (size_t)(plan.code.a - head)) == 0;
        start += plan.code.a - head;
      }
      errors_float += !float_ok;
    }
    snr[points] = x;
    rate_bit[points] = (double)errors_bit / opt->frames;
    rate_float[points] = (double)errors_float / opt->frames;
    printf("snr %6.2f dB frames %d bit-true errors %5d bler %.5f "
           "undetected %4d",
           x, opt->frames, errors_bit, rate_bit[points], undetected);
    if (opt->run_float)
      printf(" float errors %5d bler %.5f", errors_float, rate_float[points]);
    printf("\n");
    fflush(stdout);
    points++;
  }
  return report_gap(opt, snr, rate_bit, rate_float, points);
}

static int run_bler(const options_t *opt, const gal_code_t *code) {
  gal_rng_t rng;
  double snr[SNR_POINTS_MAX], rate_bit[SNR_POINTS_MAX],
      rate_float[SNR_POINTS_MAX];
  int points = 0, frame, i;
  double x;

  rng.state = opt->seed;
  for (x = opt->snr_start; x <= opt->snr_stop + 1e-9 && points < SNR_POINTS_MAX;
       x += opt->snr_step) {
    double sigma = sqrt(1.0 / (2.0 * pow(10.0, x / 10.0)));
    int errors_bit = 0, errors_float = 0, abandoned = 0, missed = 0;
    for (frame = 0; frame < opt->frames; frame++) {
      uint8_t payload[GAL_A_MAX], coded[GAL_E_MAX], float_payload[GAL_A_MAX];
      int8_t llr[GAL_E_MAX];
      double soft[GAL_E_MAX];
      gal_job_t job;
      gal_result_t result;
      int float_index;

      memset(&job, 0, sizeof(job));
      job.a = opt->a;
      job.e = opt->e;
      job.list_size = opt->list_size;
      job.rnti_count = 1;
      job.rnti[0] = (uint32_t)gal_rng_range(&rng, 0, 65535);
      job.class_mask = opt->class_mask;
      job.abandon_threshold = opt->abandon;
      for (i = 0; i < opt->a; i++) payload[i] = gal_rng_next(&rng) & 1;
      gal_encode(code, payload, job.rnti[0], coded);
      for (i = 0; i < opt->e; i++) {
        double r = (coded[i] ? -1.0 : 1.0) + sigma * gal_rng_gauss(&rng);
        soft[i] = 2.0 * r / (sigma * sigma);
        llr[i] = (int8_t)quantize(r / sigma, opt->scale);
      }
      if (gal_decode(&job, llr, &result) != 1 || result.rnti_index != 0 ||
          memcmp(result.payload, payload, (size_t)opt->a) != 0)
        errors_bit++;

      /* a missed detection is a frame the rule ends that decodes without it */
      if (result.early_end == 2) {
        abandoned++;
        job.abandon_threshold = 0;
        if (gal_decode(&job, llr, &result) == 1 && result.rnti_index == 0 &&
            memcmp(result.payload, payload, (size_t)opt->a) == 0)
          missed++;
      }
      if (opt->run_float &&
          (gal_float_decode(code, soft, 8, 1, job.rnti, &float_index,
                            float_payload) != 1 ||
           float_index != 0 ||
           memcmp(float_payload, payload, (size_t)opt->a) != 0))
        errors_float++;
    }
    snr[points] = x;
    rate_bit[points] = (double)errors_bit / opt->frames;
    rate_float[points] = (double)errors_float / opt->frames;
    printf("snr %6.2f dB frames %d bit-true errors %5d bler %.5f abandoned "
           "%5d missed %4d",
           x, opt->frames, errors_bit, rate_bit[points], abandoned, missed);
    if (opt->run_float)
      printf(" float errors %5d bler %.5f", errors_float, rate_float[points]);
    printf("\n");
    fflush(stdout);
    points++;
  }
  return report_gap(opt, snr, rate_bit, rate_float, points);
}

/* noise-only hypotheses: decode time and false alarms */
static int run_noise(const options_t *opt) {
  gal_rng_t rng;
  double time_sum = 0, share;
  int frame, i, hits = 0, flagged = 0, abandoned = 0, full = 0;

  rng.state = opt->seed;
  for (frame = 0; frame < opt->frames; frame++) {
    int8_t llr[GAL_E_MAX];
    gal_job_t job;
    gal_result_t result;
    memset(&job, 0, sizeof(job));
    job.a = opt->a;
    job.e = opt->e;
    job.list_size = opt->list_size;
    job.rnti_count = 1;
    job.rnti[0] = (uint32_t)gal_rng_range(&rng, 0, 65535);
    job.class_mask = opt->class_mask;
    job.abandon_threshold = opt->abandon;
    for (i = 0; i < opt->e; i++)
      llr[i] = (int8_t)quantize(gal_rng_gauss(&rng), opt->scale);
    hits += gal_decode(&job, llr, &result) == 1;
    flagged += result.early_end == 1;
    abandoned += result.early_end == 2;
    full = result.full_cycles;
    time_sum += (double)result.cycles / result.full_cycles;
  }
  share = time_sum / opt->frames;
  printf("noise a=%d e=%d list=%d mask=0x%03x abandon=0x%08x frames %d: mean "
         "decode time %.1f%% of the full %d cycles, %d ended on flags, %d "
         "abandoned, %d false alarms, target at most %.0f%%: %s\n",
         opt->a, opt->e, opt->list_size, opt->class_mask, opt->abandon,
         opt->frames, 100.0 * share, full, flagged, abandoned, hits,
         100.0 * TARGET_NOISE_TIME, share <= TARGET_NOISE_TIME ? "met" : "MISSED");
  return share <= TARGET_NOISE_TIME ? 0 : 1;
}

int main(int argc, char **argv) {
  options_t opt;
  gal_code_t code;
  if (parse(argc, argv, &opt) != 0) {
    fprintf(stderr,
            "usage: gal_model_bler [--a A] [--e E] [--list L] [--frames F] "
            "[--seed S] [--snr start:stop:step] [--scale C] [--class-mask M] "
            "[--abandon T] [--noise] [--no-float] [--uci]\n");
    return 2;
  }
  if (opt.uci) return run_uci(&opt);
  if (gal_code_build(opt.a, opt.e, &code) != 0) {
    fprintf(stderr, "invalid code a=%d e=%d\n", opt.a, opt.e);
    return 2;
  }
  printf("code a=%d k=%d e=%d n=%d mode=%d, list %d, class mask 0x%03x, "
         "abandonment threshold 0x%08x (theta 0x%04x), BPSK AWGN, snr is "
         "Es/N0, channel llr = clamp(round(%.3f * r / sigma), -31, 31)\n",
         opt.a, code.k, opt.e, code.n, code.mode, opt.list_size,
         opt.class_mask, opt.abandon, gal_abandon_theta(opt.abandon, code.mode),
         opt.scale);
  return opt.noise ? run_noise(&opt) : run_bler(&opt, &code);
}
