// DPI imports of the RAM flip injector, for the macro models and testbenches.
package dv_ram_pkg;

  // MODEL HOOKS
  import "DPI-C" function int dv_ram_register(
    input string path,
    input int width,
    input int depth
  );
  import "DPI-C" function int unsigned dv_ram_flip(
    input int handle,
    input int addr,
    input int chunk
  );
  import "DPI-C" function void dv_ram_write(
    input int handle,
    input int addr
  );
  import "DPI-C" function int dv_ram_active();

  // INJECTION CONTROL
  import "DPI-C" function void dv_ram_clear();
  import "DPI-C" function int dv_ram_inject(
    input string path_substring,
    input int addr,
    input int bit_index
  );
  import "DPI-C" function int dv_ram_inject_after_reads(
    input string path_substring,
    input int addr,
    input int bit_index,
    input int writes,
    input int reads
  );
  import "DPI-C" function void dv_ram_inject_random(
    input longint unsigned seed,
    input real single_rate,
    input real adjacent_double_rate
  );
  import "DPI-C" function void dv_ram_select(input string path_substring);
  import "DPI-C" function void dv_ram_next_frame();

  // COUNTERS AND LIST
  import "DPI-C" function longint unsigned dv_ram_flipped_bits();
  import "DPI-C" function longint unsigned dv_ram_single_flips();
  import "DPI-C" function longint unsigned dv_ram_double_flips();
  import "DPI-C" function int dv_ram_count();
  import "DPI-C" function string dv_ram_path(input int handle);
  import "DPI-C" function int dv_ram_width(input int handle);
  import "DPI-C" function int dv_ram_depth(input int handle);
  import "DPI-C" function void dv_ram_print();

endpackage
