import "DPI-C" function void bz_model_reset();
import "DPI-C" function void bz_model_config(
  input int array_rows,
  input int array_cols,
  input int glb_banks
);

import "DPI-C" function void bz_model_mem_write(
  input longint addr,
  input int value
);
import "DPI-C" function int bz_model_mem_read(input longint addr);

import "DPI-C" function int bz_model_check_desc(input int unsigned desc[32]);
import "DPI-C" function int bz_model_run_desc(
  input int unsigned desc[32],
  input int index,
  output int unsigned record[8]
);
import "DPI-C" function int bz_model_map_conv(
  input int c,
  input int m,
  input int h,
  input int w,
  input int r,
  input int s,
  input int u,
  input int pad_top,
  input int pad_bottom,
  input int pad_left,
  input int pad_right,
  input int flags,
  inout int unsigned desc[32]
);
import "DPI-C" function int bz_model_map_desc(inout int unsigned desc[32]);

import "DPI-C" function int bz_model_acc(
  input int n,
  input int m,
  input int e,
  input int x
);
import "DPI-C" function int bz_model_requant(
  input int acc,
  input int bias,
  input int mult,
  input int shift
);
import "DPI-C" function longint unsigned bz_model_counter(input int index);
import "DPI-C" function void bz_model_counter_clear();
import "DPI-C" function void bz_model_predict(
  input int unsigned desc[32],
  output longint unsigned counts[10]
);
import "DPI-C" function longint unsigned bz_model_cycles(input int unsigned desc[32]);
