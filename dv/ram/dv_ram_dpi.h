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
void dv_ram_write(int handle, int addr);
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
 * default). Each word of each chosen macro, or each stored word where
 * dv_ram_stored_words groups the macros, is drawn once per frame, at its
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
 * Flips at a rate per stored word and period, placed on live data.
 *
 * dv_ram_track(1) makes the models report every read and write. A word is in
 * use once it has been written since dv_ram_clear, or read in a macro marked
 * by dv_ram_hold_until_read, and only words in use take part. At every
 * dv_ram_live_period() each word in use of each chosen macro, or each
 * stored word of a group, draws once: a single flip with probability single_rate, an
 * adjacent double flip (b, b + 1) with probability adjacent_double_rate,
 * otherwise nothing. A drawn flip is armed at a cycle spread evenly over
 * period_cycles from the cycle of the call. It then waits for the next write
 * of the word and lands at the first read after that write, so it always
 * meets data that a read still uses and is seen by every read of it. A word
 * takes one flip per write, so in a word that lives through several periods
 * a later flip waits while an earlier one is due or sits on the data. In
 * macros marked by dv_ram_hold_until_read, which the pipeline never rewrites,
 * it lands at the first read after it is armed. dv_ram_limit_bits keeps the
 * flipped bits below a bound, for the tiles whose top bits hold no data. The
 * bench advances the cycle with dv_ram_set_cycle.
 */
void dv_ram_track(int on);
void dv_ram_set_cycle(unsigned long long cycle);
void dv_ram_inject_live(unsigned long long seed, double single_rate, double adjacent_double_rate);
void dv_ram_live_period(unsigned long long period_cycles);
void dv_ram_hold_until_read(const char *path_substring);
void dv_ram_limit_bits(const char *path_substring, int bits);

/*
 * A stored word is the word that one code protects. Where it is narrower
 * than the RAM word, or the RAM word is split over several macros, a draw
 * per macro word would flip a stored word at the wrong rate and could put
 * two flips into one code. dv_ram_stored_words groups the macros whose path
 * contains path_substring into the tiles of their RAM (one group per path
 * before "gen_macros", tile row and column from "gen_row[" and
 * "gen_column["), with data_bits bits of data per RAM word in stored words
 * of word_bits bits, word 0 in the lowest bits. Random and live draws in a
 * group are then made once per stored word, only on data bits, and an
 * adjacent double flip stays inside its stored word even where that word
 * spans two macros. dv_ram_clear drops the groups.
 */
void dv_ram_stored_words(const char *path_substring, int data_bits, int word_bits);
unsigned long long dv_ram_stored_words_in_use(void);

/* Drops every drawn flip that has not landed, returns how many. */
unsigned long long dv_ram_live_drop(void);

/* Words in use of the chosen macros, drawn flips not yet landed. */
unsigned long long dv_ram_words_in_use(void);
int dv_ram_words_in_use_of(int handle);
unsigned long long dv_ram_live_pending(void);

/*
 * Landed live flips in the order they landed. A write pass of a macro starts
 * at a write whose address is not above the one before, so a line store row
 * is one pass of every tile in its row RAM. write_pass is the pass of the
 * write whose data the flip met, and dv_ram_pass_order the order number of
 * a pass start among every model write.
 */
typedef struct {
  int handle;
  int addr;
  unsigned long long mask;
  int adjacent_double;
  int period;
  int write_pass;
  unsigned long long armed_cycle;
  unsigned long long landed_cycle;
  int stored_word; /* within the RAM word, -1 outside a group */
  int part;        /* 0, or 1 for the second macro of a flip that spans two */
  int low;         /* macro bit of mask bit 0 */
} dv_ram_landed_flip;

int dv_ram_landed_count(void);
const dv_ram_landed_flip *dv_ram_landed(int index);

/* Drawn flips that have not landed, as a snapshot taken by the count call. */
int dv_ram_pending_count(void);
const dv_ram_landed_flip *dv_ram_pending(int index);
int dv_ram_passes(int handle);
unsigned long long dv_ram_pass_order(int handle, int pass);
int dv_ram_find(const char *path_substring);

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
