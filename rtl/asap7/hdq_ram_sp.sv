// One-port RAM wrapper for synthesis, tiled from the ASAP7 fake macros
//
// A 256x128 array maps to one fakeram_256x128. Every other supported size is
// tiled from fakeram7_2048x39: 2048-word banks in depth, 39-bit slices in width.
// The bank of the last read is registered so that rdata holds between reads,
// as the behavioral model does. Other sizes stop elaboration.
module hdq_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  // Macro geometry
  localparam int unsigned WideDepth = 256;
  localparam int unsigned WideWidth = 128;
  localparam int unsigned BankDepth = 2048;
  localparam int unsigned SliceWidth = 39;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned Banks = DEPTH / BankDepth;
  localparam int unsigned Slices = (WIDTH + SliceWidth - 1) / SliceWidth;
  localparam int unsigned PaddedWidth = Slices * SliceWidth;
  localparam int unsigned BankSelWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned BanksRounded = 1 << $clog2(Banks);
  localparam bit Tiled = DEPTH >= BankDepth && DEPTH % BankDepth == 0 && BanksRounded == Banks;

  if (DEPTH == WideDepth && WIDTH == WideWidth) begin : g_wide

    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

  end else if (Tiled) begin : g_tiled

    logic [PaddedWidth-1:0] wdata_padded;
    logic [Banks-1:0][PaddedWidth-1:0] bank_rdata;
    logic [Banks-1:0] bank_ce;
    logic [BankSelWidth-1:0] bank_index;
    logic [BankSelWidth-1:0] read_bank;
    logic [PaddedWidth-1:0] read_padded;

    assign wdata_padded = PaddedWidth'(wdata);

    // Bank decode
    if (Banks > 1) begin : g_banked
      assign bank_index = addr[AddrWidth-1:BankAddrWidth];
    end else begin : g_single
      assign bank_index = '0;
    end

    always_comb begin
      bank_ce = '0;
      bank_ce[bank_index] = ce;
    end

    // Macro array
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (bank_ce[bank]),
            .we_in  (we),
            .addr_in(addr[BankAddrWidth-1:0]),
            .wd_in  (wdata_padded[slice*SliceWidth+:SliceWidth]),
            .rd_out (bank_rdata[bank][slice*SliceWidth+:SliceWidth])
        );
      end
    end

    // Read bank, held between reads like the macros' outputs. A single bank needs no
    // select, whose one-bit index could point past it.
    if (Banks > 1) begin : g_read_bank
      always_ff @(posedge clk) begin
        if (ce && !we) begin
          read_bank <= bank_index;
        end
      end

      assign read_padded = bank_rdata[read_bank];
    end else begin : g_one_bank
      logic unused_select;
      assign unused_select = ^{bank_index, read_bank};
      assign read_bank = '0;
      assign read_padded = bank_rdata[0];
    end
    assign rdata = read_padded[WIDTH-1:0];

    if (PaddedWidth > WIDTH) begin : g_pad
      logic [PaddedWidth-WIDTH-1:0] unused_pad;
      assign unused_pad = read_padded[PaddedWidth-1:WIDTH];
    end

  end else begin : g_unsupported

    $fatal(1, "hdq_ram_sp: no macro tiling for DEPTH=%0d WIDTH=%0d", DEPTH, WIDTH);

  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) ce |-> 32'(addr) < DEPTH)
  else $error("hdq_ram_sp: address out of range");
  a_ctrl_known :
  assert property (@(posedge clk) !$isunknown(ce) && (ce -> !$isunknown({we, addr})))
  else $error("hdq_ram_sp: unknown control");
`endif

endmodule
