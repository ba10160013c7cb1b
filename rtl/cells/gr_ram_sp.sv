// One-port RAM wrapper

module gr_ram_sp #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256,
`ifdef GR_RAM_MACROS
    parameter bit USE_MACROS = 1'b1,
`else
    parameter bit USE_MACROS = 1'b0,
`endif
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int BITS = WIDTH * DEPTH;
  localparam int FLOP_LIMIT = 4096;

  // Macro choice
  localparam bit FITS_FLOPS = BITS <= FLOP_LIMIT;
  localparam bit FITS_128X64 = !FITS_FLOPS && DEPTH <= 128 && WIDTH <= 64;
  localparam bit FITS_256X34 = !FITS_FLOPS && !FITS_128X64 && DEPTH <= 1024 && WIDTH <= 34;
  localparam bit FITS_2048X39 = !FITS_FLOPS && !FITS_128X64 && !FITS_256X34 && DEPTH <= 2048
      && WIDTH <= 39;
  localparam int BANKS = (DEPTH + 255) / 256;

  if (!FITS_FLOPS && !FITS_128X64 && !FITS_256X34 && !FITS_2048X39) begin : g_unsupported
    $fatal(1, "gr_ram_sp: no macro mapping for %0d x %0d", DEPTH, WIDTH);
  end

  if (!USE_MACROS || FITS_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
    end

    // Read into the output register, which holds until the next read
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    localparam int MACRO_W = FITS_128X64 ? 64 : FITS_2048X39 ? 39 : 34;
    localparam int MACRO_ADDR_W = FITS_128X64 ? 7 : FITS_2048X39 ? 11 : 8;
    localparam int MACROS = (FITS_128X64 || FITS_2048X39) ? 1 : BANKS;
    localparam int BANK_W = (MACROS > 1) ? $clog2(MACROS) : 1;
    localparam int SLOTS = 1 << BANK_W;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [BANK_W-1:0] bank;
    logic [BANK_W-1:0] bank_r;
    logic [MACRO_W-1:0] macro_wdata;
    logic [MACRO_W-1:0] macro_rdata[SLOTS];
    logic read_r;
    logic [WIDTH-1:0] hold_r;
    logic [WIDTH-1:0] read_data;

    // Split the address into bank and row
    assign macro_addr = MACRO_ADDR_W'(i_addr);
    if (MACROS > 1) begin : g_bank
      assign bank = i_addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one
      assign bank = '0;
    end
    assign macro_wdata = MACRO_W'(i_wdata);

    // Fill unused read slots, so the output mux has 2^n inputs
    for (genvar index = MACROS; index < SLOTS; index++) begin : g_unused
      assign macro_rdata[index] = '0;
    end

    for (genvar index = 0; index < MACROS; index++) begin : g_macro
      logic enable;
      assign enable = i_en && (bank == BANK_W'(index));
      if (FITS_128X64) begin : g_128x64
        fakeram7_128x64 u_ram (
            .rd_out (macro_rdata[index]),
            .addr_in(macro_addr),
            .we_in  (i_we),
            .wd_in  (macro_wdata),
            .clk    (i_clk),
            .ce_in  (enable)
        );
      end else if (FITS_2048X39) begin : g_2048x39
        fakeram7_2048x39 u_ram (
            .rd_out (macro_rdata[index]),
            .addr_in(macro_addr),
            .we_in  (i_we),
            .wd_in  (macro_wdata),
            .clk    (i_clk),
            .ce_in  (enable)
        );
      end else begin : g_256x34
        fakeram7_256x34 u_ram (
            .rd_out (macro_rdata[index]),
            .addr_in(macro_addr),
            .we_in  (i_we),
            .wd_in  (macro_wdata),
            .clk    (i_clk),
            .ce_in  (enable)
        );
      end
    end

    // Track which macro answers the read
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        bank_r <= bank;
      end
    end

    // Hold the last read data, because a macro output is not kept while idle
    assign read_data = WIDTH'(macro_rdata[bank_r]);
    always_ff @(posedge i_clk) begin
      if (read_r) begin
        hold_r <= read_data;
      end
    end

    assign o_rdata = read_r ? read_data : hold_r;

  end

`ifndef SYNTHESIS
  // Address inside the array
  property p_addr_in_range;
    @(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range)
  else $error("gr_ram_sp: address %0d outside depth %0d", i_addr, DEPTH);
`endif

endmodule
