#ifndef DV_RAM_DPI_H
#define DV_RAM_DPI_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Bit flips for the RAM macro models.
 *
 * Every model registers once at time 0 with its instance path. On each read
 * it asks for an XOR mask, 32 bits at a time, and applies it to the stored
 * word before returning it, so a flip stays until the word is rewritten.
 * Paths are matched by substring ("u_sdn.u_store" selects every macro of
 * that store). Addresses and bits are those of one macro, not of the
 * da_ram_sp word that it is a tile of.
 */

/* Called by the models. */
int dv_ram_register(const char *path, int width, int depth);
unsigned int dv_ram_flip(int handle, int addr, int chunk);
int dv_ram_active(void);

/* Drops every armed flip, stops random injection and zeroes the counters. */
void dv_ram_clear(void);

/*
 * Arms one flip of bit `bit` in word `addr` of every registered macro whose
 * path contains `path_substring`. It is applied at the next read of that
 * word. Returns the number of macros armed, so inject after time 0. Two
 * calls on the same word give a double flip at the same read.
 */
int dv_ram_inject(const char *path_substring, int addr, int bit);

/*
 * Random flips in the macros chosen by dv_ram_select (all of them by
 * default). Each word of each chosen macro is drawn once per frame, at its
 * first read in that frame: with probability single_rate one bit flips, with
 * probability adjacent_double_rate two neighbouring bits (b, b + 1) flip,
 * otherwise nothing. A frame ends at dv_ram_next_frame(). The draw depends
 * only on the seed, the macro path, the address and the frame number, so it
 * does not change with read order. Rates of zero stop the injection.
 */
void dv_ram_inject_random(unsigned long long seed, double single_rate, double adjacent_double_rate);
void dv_ram_select(const char *path_substring);
void dv_ram_next_frame(void);

/*
 * 64-bit values are unsigned long long, as in the prototypes that simulators
 * generate for longint unsigned, so both headers can meet in one file.
 */

/* Flips applied since the last dv_ram_clear. */
unsigned long long dv_ram_flipped_bits(void);
unsigned long long dv_ram_single_flips(void);
unsigned long long dv_ram_double_flips(void);

/* Registered macros, by handle from 0 to dv_ram_count() - 1. */
int dv_ram_count(void);
const char *dv_ram_path(int handle);
int dv_ram_width(int handle);
int dv_ram_depth(int handle);
void dv_ram_print(void);

#ifdef __cplusplus
}
#endif

#endif
