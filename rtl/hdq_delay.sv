// Valid and data delay of DEPTH flop stages, each loading its data only with a valid entry
module hdq_delay #(
    parameter int unsigned DEPTH = 1,
    parameter type data_t = logic
) (
    input logic clk,
    input logic rst_n,

    input logic  in_valid,
    input data_t in_data,

    output logic  out_valid,
    output data_t out_data
);

  logic  [DEPTH:0] stage_valid;
  data_t           stage_data  [DEPTH+1];

  if (DEPTH < 1) begin : g_depth_check
    $error("hdq_delay: DEPTH must be at least 1");
  end

  assign stage_valid[0] = in_valid;
  assign stage_data[0]  = in_data;

  for (genvar stage = 0; stage < DEPTH; stage++) begin : g_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid[stage+1] <= 1'b0;
        stage_data[stage+1]  <= '0;
      end else begin
        stage_valid[stage+1] <= stage_valid[stage];
        if (stage_valid[stage]) begin
          stage_data[stage+1] <= stage_data[stage];
        end
      end
    end
  end

  assign out_valid = stage_valid[DEPTH];
  assign out_data  = stage_data[DEPTH];

`ifndef SYNTHESIS
  a_entry_arrives :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##DEPTH out_valid)
  else $error("hdq_delay: entry lost on its way");
  a_entry_entered :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, DEPTH))
  else $error("hdq_delay: entry that did not enter");
  a_data_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data == $past(
      in_data, DEPTH
  ))
  else $error("hdq_delay: entry changed on its way");
`endif

endmodule
