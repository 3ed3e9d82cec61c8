// Types of the generated memory tables (hb_cfg_<build>.h).
#ifndef HB_CFG_TYPES_H
#define HB_CFG_TYPES_H

struct hb_build_cfg {
  int build_id;
  int nmem;
  int ngrp;
  int spare_rows;
  int spare_cols;
  int log_depth;
  int fuse_words;
  int aw_sum;
  int dw_sum;
  int waw_sum;
};

struct hb_mem_cfg {
  int depth;
  int width;
  int cmux;
  int rows;
  int rlat;
  int stages;
  int ce_pol;
  int we_pol;
  int mask_pol;
  int layout;
  int twist;
  int group;
  int weight;
  int aw;
  int raw;
  int caw;
  int bw;
  int wbg;
  int aoff;
  int doff;
  int ports;
  int waoff;
  int perm[16];
  int inv[16];
};

#endif
