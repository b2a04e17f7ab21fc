// IRQ_STATUS and IRQ_MASK of the instance's and the burst trigger's register files.
// A source pulse sets its IRQ_STATUS bit at the next edge, and the bit stays set until a
// write of one clears it. IRQ_MASK is held in three copies, which the owner's scrubber
// visits with the settings. The owner registers the interrupt itself, because the two
// blocks' timings differ.
module hdq_ctrl_irq
  import hdq_pkg::*;
#(
    parameter int unsigned WIDTH = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                        status_write,
    input logic                        mask_write,
    input logic [  APB_DATA_WIDTH-1:0] write_data,
    input logic [APB_DATA_WIDTH/8-1:0] write_strb,
    input logic [           WIDTH-1:0] set,
    input logic                        mask_scrub,

    output logic [WIDTH-1:0] status,
    output logic [WIDTH-1:0] status_next,
    output logic [WIDTH-1:0] mask,
    output logic [WIDTH-1:0] mask_next,
    output logic             mask_corrected
);

  logic [WIDTH-1:0] clear;
  logic [WIDTH-1:0] mask_merged;

  // Write-one-to-clear and byte merges
  assign clear = status_write ? WIDTH'(merge_bytes('0, write_data, write_strb)) : '0;
  assign mask_merged = WIDTH'(merge_bytes(APB_DATA_WIDTH'(mask), write_data, write_strb));

  // An event in the clearing cycle stays set, so none is lost
  assign status_next = (status & ~clear) | set;
  assign mask_next = mask_write ? mask_merged : mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else begin
      status <= status_next;
    end
  end

  // IRQ_MASK in three copies
  hdq_ctrl_tmr #(
      .WIDTH(WIDTH)
  ) u_mask (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (mask_write),
      .load_value(mask_merged),
      .scrub     (mask_scrub),
      .value     (mask),
      .corrected (mask_corrected)
  );

`ifndef SYNTHESIS
  // A source can pulse in the cycle that releases reset, whose edge the flops still spend in
  // reset, so the set check takes the sampled rst_n as well
  for (genvar position = 0; position < WIDTH; position++) begin : g_status_bit
    a_status_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && set[position] |=> status[position])
    else $error("hdq_ctrl_irq: a source event did not set its IRQ_STATUS bit");

    a_status_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        status[position] && !clear[position] |=> status[position])
    else $error("hdq_ctrl_irq: an IRQ_STATUS bit fell without a write of one");

    a_status_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !status[position] && !set[position] |=> !status[position])
    else $error("hdq_ctrl_irq: an IRQ_STATUS bit was set without its source");
  end

  // The burst trigger's interrupt is registered from mask_next, so it must be the next vote
  a_mask_next :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> mask == $past(mask_next))
  else $error("hdq_ctrl_irq: IRQ_MASK differs from the value it was to take");
`endif

endmodule
