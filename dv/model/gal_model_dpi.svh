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

// bit r of segment_pass is set when segment r passed its CRC, and metric<r>
// is its winner's absolute metric, -1 for no hit or no segment r
import "DPI-C" function int gal_model_uci_decode(
  input int a,
  input int e_uci,
  input int list_size,
  input int class_mask,
  input byte llr[16385],
  output bit [1705:0] payload,
  output int segment_pass,
  output int metric0,
  output int metric1,
  output int list_steps,
  output int nodes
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

// the segment count, or -1; both segments of a job share this code
import "DPI-C" function int gal_model_uci_code(
  input int a,
  input int e_uci,
  output int n_log2,
  output int mode,
  output byte unsigned frozen[1024],
  output byte unsigned parity[1024]
);

`endif
