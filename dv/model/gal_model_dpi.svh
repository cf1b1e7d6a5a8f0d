`ifndef GAL_MODEL_DPI_SVH
`define GAL_MODEL_DPI_SVH

import "DPI-C" function int gal_model_decode(
  input int a,
  input int e,
  input int list_size,
  input int rnti_count,
  input int rnti0,
  input int rnti1,
  input int rnti2,
  input int rnti3,
  input int class_mask,
  input int threshold,
  input byte llr[8192],
  output int rnti_index,
  output int abs_metric,
  output bit [159:0] payload,
  output int list_steps,
  output int nodes,
  output int decided,
  output int early_end
);

import "DPI-C" function int gal_model_code_params(
  input  int a,
  input  int e,
  output int n_log2,
  output int mode
);

// records[3*i], [3*i+1], [3*i+2] hold level, index and class of node i
import "DPI-C" function int gal_model_schedule(
  input int a,
  input int e,
  input int class_mask,
  output int records[1536],
  input int max
);

import "DPI-C" function int gal_model_frozen(
  input int a,
  input int e,
  output byte unsigned frozen[512]
);

`endif
