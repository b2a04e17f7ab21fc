// Spectrum banks of one lane and their accumulate pipeline.
// A report is tagged with the bank that accumulates in its admission cycle, binned, and
// held in its slot's register until the slot's turn in a fixed 8-cycle frame: a read at
// phase 2s and the write of the incremented count five cycles later, at an odd phase.
// That write always lands before the slot's next read, so nothing is forwarded. The
// readout and clear ports of the top reach a bank only while no increment is tagged for it.
module hdq_spectra_lane
  import hdq_pkg::*;
#(
    parameter  int unsigned SLOTS         = NUM_SLOTS,
    parameter  int unsigned BINS          = SPEC_BINS,
    localparam int unsigned SlotWidth     = $clog2(SLOTS),
    localparam int unsigned BinWidth      = $clog2(BINS),
    localparam int unsigned BankDepth     = SLOTS * BINS,
    localparam int unsigned BankAddrWidth = $clog2(BankDepth)
) (
    input logic clk,
    input logic rst_n,

    input hdq_report_t report,

    // Integration that accumulated in the previous cycle, the admission cycle of the
    // report in our tag register
    input logic                          acc_open,
    input logic                          acc_bank,
    input logic              [SLOTS-1:0] acc_mask,
    input hdq_spec_bin_cfg_t [SLOTS-1:0] acc_map,

    // Readout and clear ports
    input  logic [   SPEC_BANKS-1:0]                      read_enable,
    input  logic [BankAddrWidth-1:0]                      read_addr,
    output logic [   SPEC_BANKS-1:0][SPEC_CODE_WIDTH-1:0] bank_rdata,
    input  logic [   SPEC_BANKS-1:0]                      clear_enable,
    input  logic [   SPEC_BANKS-1:0][  BankAddrWidth-1:0] clear_addr,

    // A tagged report or increment of each bank is anywhere in the lane (registered)
    output logic [SPEC_BANKS-1:0] pending,

    // A report counted in this cycle, and each read of the accumulation after its decode
    output logic                 counted,
    output logic                 counted_bank,
    output logic                 increment_valid,
    output logic                 increment_bank,
    output logic [SlotWidth-1:0] increment_slot,
    output logic                 increment_single,
    output logic                 increment_double
);

  localparam int unsigned FrameCycles = 8;
  localparam int unsigned FrameWidth = $clog2(FrameCycles);
  localparam logic [SPEC_COUNT_WIDTH-1:0] CountMax = '1;

  typedef struct packed {
    logic                     valid;
    logic                     bank;
    logic [BankAddrWidth-1:0] addr;
  } access_t;

  // Reports in their admission cycle, then at the tag
  hdq_report_t report_admit;
  // Only assertions read the early mark
  /* verilator lint_off UNUSEDSIGNAL */
  hdq_report_t report_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_admit <= '0;
      report_q     <= '0;
    end else begin
      report_admit <= report;
      report_q     <= report_admit;
    end
  end

  // Tag and bin
  logic [SlotWidth-1:0] report_slot;

  assign report_slot  = report_q.event_data.channel[SlotWidth-1:0];
  assign counted      = report_q.valid && acc_open && acc_mask[report_slot];
  assign counted_bank = acc_bank;

  logic                 binned_valid;
  logic [SlotWidth-1:0] binned_slot;
  logic                 binned_bank;
  logic [ BinWidth-1:0] binned_bin;

  hdq_spectra_bin #(
      .SLOTS(SLOTS),
      .BINS (BINS)
  ) u_bin (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (counted),
      .in_slot  (report_slot),
      .in_bank  (acc_bank),
      .in_class (report_q.event_data.event_class),
      .in_energy(report_q.event_data.payload[ENERGY_WIDTH-1:0]),
      .in_map   (acc_map[report_slot]),
      .out_valid(binned_valid),
      .out_slot (binned_slot),
      .out_bank (binned_bank),
      .out_bin  (binned_bin)
  );

  // Frame phase
  logic [FrameWidth-1:0] frame_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_phase <= '0;
    end else begin
      frame_phase <= frame_phase + 1'b1;
    end
  end

  // Holding registers, one a slot
  logic    [    SLOTS-1:0]               held;
  logic    [    SLOTS-1:0]               held_bank;
  logic    [    SLOTS-1:0][BinWidth-1:0] held_bin;
  logic                                  turn;
  logic    [SlotWidth-1:0]               turn_slot;
  access_t                               acc_read;

  assign turn = !frame_phase[0] && 32'(frame_phase[FrameWidth-1:1]) < SLOTS;
  assign turn_slot = SlotWidth'(frame_phase[FrameWidth-1:1]);
  assign acc_read = '{
          valid: turn && held[turn_slot],
          bank: held_bank[turn_slot],
          addr: {turn_slot, held_bin[turn_slot]}
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= '0;
      held_bank <= '0;
      held_bin  <= '0;
    end else begin
      if (acc_read.valid) begin
        held[turn_slot] <= 1'b0;
      end
      if (binned_valid) begin
        held[binned_slot]      <= 1'b1;
        held_bank[binned_slot] <= binned_bank;
        held_bin[binned_slot]  <= binned_bin;
      end
    end
  end

  // Read-modify-write pipeline: read, raw code, decode, increment, encode, write
  typedef struct packed {
    logic                     bank;
    logic [BankAddrWidth-1:0] addr;
  } target_t;

  target_t                        acc_target;
  logic                           read_valid;
  logic                           code_valid;
  // Addresses of the read and code stages are for the proof only
  /* verilator lint_off UNUSEDSIGNAL */
  target_t                        read_target;
  target_t                        code_target;
  /* verilator lint_on UNUSEDSIGNAL */
  access_t                        decode_stage;
  logic                           decode_valid;
  target_t                        decode_target;
  logic    [SPEC_COUNT_WIDTH-1:0] decode_count;
  logic                           decode_single;
  logic                           decode_double;
  access_t                        add_stage;
  logic    [SPEC_COUNT_WIDTH-1:0] add_count;
  access_t                        write_stage;
  logic    [ SPEC_CODE_WIDTH-1:0] write_code;
  logic    [SPEC_COUNT_WIDTH-1:0] count_next;
  logic    [ SPEC_CODE_WIDTH-1:0] encoded;

  assign acc_target = '{bank: acc_read.bank, addr: acc_read.addr};

  hdq_spectra_decode #(
      .tag_t(target_t)
  ) u_decode (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (acc_read.valid),
      .in_word   (1'b1),
      .in_tag    (acc_target),
      .read_valid(read_valid),
      .read_tag  (read_target),
      .rdata     (bank_rdata[read_target.bank]),
      .code_valid(code_valid),
      .code_tag  (code_target),
      .out_valid (decode_valid),
      .out_tag   (decode_target),
      .out_count (decode_count),
      .out_single(decode_single),
      .out_double(decode_double)
  );

  assign decode_stage = '{valid: decode_valid, bank: decode_target.bank, addr: decode_target.addr};

  // An uncorrectable bin restarts from zero with this report in it
  always_comb begin
    if (decode_double) begin
      count_next = SPEC_COUNT_WIDTH'(1);
    end else if (decode_count == CountMax) begin
      count_next = CountMax;
    end else begin
      count_next = decode_count + 1'b1;
    end
  end

  hdq_secded_enc #(
      .DATA_WIDTH(SPEC_COUNT_WIDTH)
  ) u_enc (
      .data(add_count),
      .code(encoded)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_stage   <= '0;
      add_count   <= '0;
      write_stage <= '0;
      write_code  <= '0;
    end else begin
      add_stage <= decode_stage;
      add_count <= count_next;

      write_stage <= add_stage;
      write_code <= encoded;
    end
  end

  assign increment_valid  = decode_stage.valid;
  assign increment_bank   = decode_stage.bank;
  assign increment_slot   = decode_stage.addr[BankAddrWidth-1-:SlotWidth];
  assign increment_single = decode_single;
  assign increment_double = decode_double;

  // Tagged work still in the lane
  logic [SPEC_BANKS-1:0] pending_now;

  always_comb begin
    for (int bank = 0; bank < SPEC_BANKS; bank++) begin
      pending_now[bank] = (counted && acc_bank == 1'(bank)) ||
          (binned_valid && binned_bank == 1'(bank)) ||
          (read_valid && read_target.bank == 1'(bank)) ||
          (code_valid && code_target.bank == 1'(bank)) ||
          (decode_stage.valid && decode_stage.bank == 1'(bank)) ||
          (add_stage.valid && add_stage.bank == 1'(bank)) ||
          (write_stage.valid && write_stage.bank == 1'(bank));
      for (int slot = 0; slot < SLOTS; slot++) begin
        pending_now[bank] |= held[slot] && held_bank[slot] == 1'(bank);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      pending <= pending_now;
    end
  end

  // Banks
  logic [SPEC_BANKS-1:0] port_acc_read;
  logic [SPEC_BANKS-1:0] port_acc_write;

  for (genvar bank = 0; bank < SPEC_BANKS; bank++) begin : g_bank
    logic                       ce;
    logic                       we;
    logic [  BankAddrWidth-1:0] addr;
    logic [SPEC_CODE_WIDTH-1:0] wdata;

    assign port_acc_read[bank] = acc_read.valid && acc_read.bank == 1'(bank);
    assign port_acc_write[bank] = write_stage.valid && write_stage.bank == 1'(bank);

    // The code of a zero count is all zeros, which is what a clear writes
    assign ce = port_acc_read[bank] || port_acc_write[bank] || read_enable[bank] ||
        clear_enable[bank];
    assign we = port_acc_write[bank] || clear_enable[bank];

    always_comb begin
      if (port_acc_read[bank]) begin
        addr = acc_read.addr;
      end else if (port_acc_write[bank]) begin
        addr = write_stage.addr;
      end else if (read_enable[bank]) begin
        addr = read_addr;
      end else begin
        addr = clear_addr[bank];
      end
    end

    assign wdata = port_acc_write[bank] ? write_code : '0;

    hdq_ram_sp #(
        .DEPTH(BankDepth),
        .WIDTH(SPEC_CODE_WIDTH)
    ) u_ram (
        .clk  (clk),
        .ce   (ce),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(bank_rdata[bank])
    );

`ifndef SYNTHESIS
    // Bank port assertions
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {port_acc_read[bank], port_acc_write[bank], read_enable[bank], clear_enable[bank]}
    ))
    else $error("hdq_spectra_lane: two accesses to bank %0d in one cycle", bank);
`endif
  end

`ifndef SYNTHESIS
  // Assertions
  a_holding_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      binned_valid |-> !held[binned_slot] || (acc_read.valid && turn_slot == binned_slot))
  else $error("hdq_spectra_lane: slot %0d holding register overflows", binned_slot);

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_read.valid |-> ##5 write_stage.valid && write_stage.addr == $past(
      acc_read.addr, 5
  ))
  else $error("hdq_spectra_lane: increment not written five cycles after its read");

  a_write_odd_phase :
  assert property (@(posedge clk) disable iff (!rst_n) write_stage.valid |-> frame_phase[0])
  else $error("hdq_spectra_lane: increment written at an even phase");

  a_report_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      report_q.valid |-> 32'(report_q.event_data.channel[SlotWidth-1:0]) < SLOTS)
  else $error("hdq_spectra_lane: report of slot %0d", report_q.event_data.channel);

`endif

  if (SLOTS < 2 || SLOTS > FrameCycles / 2 || (1 << SlotWidth) != SLOTS) begin : g_slots_check
    $error("hdq_spectra_lane: SLOTS must be 2 or 4, not %0d", SLOTS);
  end

endmodule
