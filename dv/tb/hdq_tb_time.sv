// GNSS PPS and UTC broadcast source
module hdq_tb_time (
    input  logic                   clk,
    input  longint unsigned        cycle,
    input  int                     log_file,
    output logic                   pps_async,
    output logic                   utc_valid,
    output logic            [31:0] utc_word
);
  timeunit 1ns; timeprecision 1ps;

  localparam realtime ClockPeriod = 2.222ns;

  int pps_count;
  int utc_count;
  longint unsigned last_pps_edge;
  longint unsigned last_utc_edge;

  initial begin
    pps_async = 1'b0;
    utc_valid = 1'b0;
    utc_word  = '0;
    pps_count = 0;
    utc_count = 0;
  end

  // The edge is placed mid-cycle, away from the sampling edge, so the
  // synchronizer sees it at the next clock edge on every simulator.
  task automatic pps_pulse(input int high_cycles);
    longint unsigned seen_at;
    @(posedge clk);
    #(ClockPeriod / 2);
    pps_async = 1'b1;
    @(posedge clk);
    seen_at = cycle;
    last_pps_edge = seen_at;
    pps_count++;
    if (log_file != 0) $fdisplay(log_file, "%0d PPS", seen_at);
    repeat (high_cycles - 1) @(posedge clk);
    #(ClockPeriod / 2);
    pps_async = 1'b0;
  endtask

  // one-cycle strobe, captured by the design at the next edge
  task automatic utc_send(input logic [31:0] word);
    @(posedge clk);
    utc_valid <= 1'b1;
    utc_word  <= word;
    last_utc_edge = cycle + 1;
    if (log_file != 0) $fdisplay(log_file, "%0d UTC %08h", cycle + 1, word);
    utc_count++;
    @(posedge clk);
    utc_valid <= 1'b0;
    utc_word  <= '0;
  endtask

  // strobes on `count` consecutive edges from the next one on, the word
  // counting up from `first_word`
  task automatic utc_train(input int count, input logic [31:0] first_word);
    @(posedge clk);
    for (int index = 0; index < count; index++) begin
      utc_valid <= 1'b1;
      utc_word  <= first_word + 32'(index);
      last_utc_edge = cycle + 1;
      if (log_file != 0) $fdisplay(log_file, "%0d UTC %08h", cycle + 1, first_word + 32'(index));
      utc_count++;
      @(posedge clk);
    end
    utc_valid <= 1'b0;
    utc_word  <= '0;
  endtask

endmodule
