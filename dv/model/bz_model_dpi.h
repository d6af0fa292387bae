#ifndef BZ_MODEL_DPI_H
#define BZ_MODEL_DPI_H

#ifdef __cplusplus
extern "C" {
#endif

/* Argument types are those Verilator generates for bz_model_dpi.svh */

/* STATE */
void bz_model_reset(void);
void bz_model_config(int array_rows, int array_cols, int glb_banks);

/* MEMORY IMAGE */
void bz_model_mem_write(long long addr, int value);
int bz_model_mem_read(long long addr);

/* DESCRIPTORS */
int bz_model_check_desc(const unsigned int *desc);
int bz_model_run_desc(const unsigned int *desc, int index, unsigned int *record);
int bz_model_map_conv(int c, int m, int h, int w, int r, int s, int u, int pad_top, int pad_bottom,
                      int pad_left, int pad_right, int flags, unsigned int *desc);
int bz_model_map_desc(unsigned int *desc);

/* RESULTS */
int bz_model_acc(int n, int m, int e, int x);
int bz_model_requant(int acc, int bias, int mult, int shift);
unsigned long long bz_model_counter(int index);
void bz_model_counter_clear(void);
void bz_model_predict(const unsigned int *desc, unsigned long long *counts);
unsigned long long bz_model_cycles(const unsigned int *desc);

#ifdef __cplusplus
}
#endif

#endif
