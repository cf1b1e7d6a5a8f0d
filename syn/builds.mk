# named builds of gal_pkg: the defines that lower its base sizes, full size when none is named
LAYOUT_BUILDS := list2-n128 list2-n64 list1-n128 list1-n64 n128 enc-n128 top-small engine1 \
  basestation

BUILD_DEFINES_list2-n128 := GAL_LIST_MAX=2 GAL_DEC_LOG_N_MAX=7 GAL_FG_WIDTH=16 GAL_NODE_MAX=16
BUILD_DEFINES_list2-n64 := GAL_LIST_MAX=2 GAL_DEC_LOG_N_MAX=6 GAL_FG_WIDTH=16 GAL_NODE_MAX=16
BUILD_DEFINES_list1-n128 := GAL_LIST_MAX=1 GAL_DEC_LOG_N_MAX=7 GAL_FG_WIDTH=16 GAL_NODE_MAX=16
BUILD_DEFINES_list1-n64 := GAL_LIST_MAX=1 GAL_DEC_LOG_N_MAX=6 GAL_FG_WIDTH=16 GAL_NODE_MAX=16
BUILD_DEFINES_n128 := GAL_DEC_LOG_N_MAX=7 GAL_FG_WIDTH=32
BUILD_DEFINES_enc-n256 := GAL_ENC_LOG_N_MAX=8 GAL_DEC_LOG_N_MAX=8
# the RAM wrappers' macro limit is lowered with N, so that gal_cons's schedule RAM stays a macro
BUILD_DEFINES_enc-n128 := GAL_ENC_LOG_N_MAX=7 GAL_DEC_LOG_N_MAX=6 GAL_FG_WIDTH=16 GAL_NODE_MAX=16 GAL_MACRO_BITS_MIN=1024

# the whole design at decoder and encoder N of 128 and L = 2, for its gate-level test
BUILD_DEFINES_top-small := GAL_LIST_MAX=2 GAL_DEC_LOG_N_MAX=7 GAL_ENC_LOG_N_MAX=7 GAL_FG_WIDTH=16 \
  GAL_NODE_MAX=16 GAL_MACRO_BITS_MIN=1024

# the whole design with one list engine, as in release 1.0
BUILD_DEFINES_engine1 := GAL_ENGINE_COUNT=1

# the whole design with uplink decoding, at decoder N of 1,024
BUILD_DEFINES_basestation := GAL_DEC_LOG_N_MAX=10 GAL_UCI_DECODE=1

# layout build of each unit past 40,000 cells at full size
LAYOUT_BUILD_gal_rrec := list1-n64
LAYOUT_BUILD_gal_cons := enc-n128
LAYOUT_BUILD_gal_cons_rank := enc-n128
LAYOUT_BUILD_gal_cons_pi := enc-n128
LAYOUT_BUILD_gal_cons_sched := enc-n128
LAYOUT_BUILD_gal_tree := list1-n128
LAYOUT_BUILD_gal_node := list1-n128
LAYOUT_BUILD_gal_crc := list1-n64
LAYOUT_BUILD_gal_enc := enc-n128
