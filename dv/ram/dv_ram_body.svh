// Array and flip injection of the fakeram7 models, included after BITS and WORDS.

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

  localparam int CHUNKS = (BITS + 31) / 32;

  logic [BITS-1:0] cells[WORDS];
  int              handle;

  initial handle = dv_ram_register($sformatf("%m"), BITS, WORDS);

  // Read data is unknown after a write and in idle cycles, as in the macro's own model.
  // Flips are applied to the stored word, so they persist until the word is rewritten.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        cells[addr_in] <= wd_in;
        rd_out <= 'x;
        if (dv_ram_active() != 0) dv_ram_write(handle, int'(addr_in));
      end else begin
        logic [BITS-1:0] mask;
        logic [31:0] chunk_mask;
        logic [BITS-1:0] word;
        mask = '0;
        if (dv_ram_active() != 0) begin
          for (int chunk = 0; chunk < CHUNKS; chunk++) begin
            chunk_mask = dv_ram_flip(handle, int'(addr_in), chunk);
            for (int i = 0; i < 32 && 32 * chunk + i < BITS; i++) mask[32*chunk+i] = chunk_mask[i];
          end
        end
        word = cells[addr_in] ^ mask[BITS-1:0];
        cells[addr_in] <= word;
        rd_out <= word;
      end
    end else begin
      rd_out <= 'x;
    end
  end
