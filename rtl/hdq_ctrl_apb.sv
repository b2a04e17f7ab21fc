// APB4 access sequence of the instance's and the burst trigger's register files.
// The request is registered in the setup phase, the register file decodes it in the first
// access cycle, and the answer comes from flops in the second, so an access takes one wait
// state. The kind of register decides which accesses are refused. A read that the register
// file marks as deferred in the setup phase waits instead for its data from another unit,
// as the instance's counter reads do.
module hdq_ctrl_apb
  import hdq_pkg::*;
#(
    parameter type apb_req_t = hdq_apb_req_t,
    parameter type apb_rsp_t = hdq_apb_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,

    // Access registered in the setup phase
    output logic                        access_pwrite,
    output logic [  APB_ADDR_WIDTH-1:0] access_addr,
    output logic [  APB_DATA_WIDTH-1:0] access_wdata,
    output logic [APB_DATA_WIDTH/8-1:0] access_strb,

    // Decode in the first access cycle: the register's kind, whether a shadowed register
    // takes the written value, and whether a write-only register refuses it
    output logic                               decode,
    input  hdq_reg_kind_e                      decode_kind,
    input  logic                               decode_legal,
    input  logic                               decode_refused,
    input  logic          [APB_DATA_WIDTH-1:0] decode_rdata,

    // Reads answered by another unit
    input  logic                      deferred_read,
    output logic                      deferred_start,
    input  logic                      deferred_valid,
    input  logic [APB_DATA_WIDTH-1:0] deferred_data,

    // Write of an access that was not refused, in its last cycle
    output logic write
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_DECODE,
    APB_DEFERRED,
    APB_RESPOND
  } apb_state_e;

  apb_state_e                      state;
  logic                            decode_error;
  logic                            write_allowed;
  logic                            rsp_ready;
  logic                            rsp_error;
  logic       [APB_DATA_WIDTH-1:0] rsp_data;

  assign decode = state == APB_DECODE;
  assign deferred_start = state == APB_IDLE && apb_req.psel && deferred_read;
  assign write = state == APB_RESPOND && write_allowed;

  always_comb begin
    decode_error = 1'b0;
    if (decode_kind == KIND_NONE) begin
      decode_error = 1'b1;
    end else if (access_pwrite) begin
      case (decode_kind)
        KIND_READ_ONLY, KIND_COUNTER: decode_error = 1'b1;
        KIND_SHADOW: decode_error = !decode_legal;
        KIND_WRITE_ONLY: decode_error = decode_refused;
        default: decode_error = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= APB_IDLE;
      access_pwrite <= 1'b0;
      access_addr   <= '0;
      access_wdata  <= '0;
      access_strb   <= '0;
      write_allowed <= 1'b0;
      rsp_ready     <= 1'b0;
      rsp_error     <= 1'b0;
      rsp_data      <= '0;
    end else begin
      unique case (state)
        APB_IDLE: begin
          // A master that entered its access phase during reset is taken here as well,
          // one cycle late, so it still completes after reset.
          if (apb_req.psel) begin
            state         <= deferred_read ? APB_DEFERRED : APB_DECODE;
            access_pwrite <= apb_req.pwrite;
            access_addr   <= apb_req.paddr;
            access_wdata  <= apb_req.pwdata;
            access_strb   <= apb_req.pstrb;
          end
        end
        APB_DECODE: begin
          state         <= APB_RESPOND;
          write_allowed <= access_pwrite && !decode_error;
          rsp_ready     <= 1'b1;
          rsp_error     <= decode_error;
          rsp_data      <= (decode_error || access_pwrite) ? '0 : decode_rdata;
        end
        APB_DEFERRED: begin
          if (deferred_valid) begin
            state     <= APB_RESPOND;
            rsp_ready <= 1'b1;
            rsp_data  <= deferred_data;
          end
        end
        APB_RESPOND: begin
          state         <= APB_IDLE;
          write_allowed <= 1'b0;
          rsp_ready     <= 1'b0;
          rsp_error     <= 1'b0;
          rsp_data      <= '0;
        end

        // The four states fill the 2-bit code, so no value reaches this arm
        /* verilator coverage_off */
        default: state <= APB_IDLE;
        /* verilator coverage_on */
      endcase
    end
  end

  assign apb_rsp.pready  = rsp_ready;
  assign apb_rsp.pslverr = rsp_error;
  assign apb_rsp.prdata  = rsp_data;

  logic unused_bits;
  assign unused_bits = ^{apb_req.pprot, apb_req.penable};

`ifndef SYNTHESIS
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_rsp.pready |-> apb_req.psel && apb_req.penable)
  else $error("hdq_ctrl_apb: PREADY outside an access phase");

  // A setup phase in the last cycle of reset is taken one cycle late, so the sampled reset
  // leaves it out
  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && apb_req.psel && !apb_req.penable && !deferred_read |=>
      !apb_rsp.pready ##1 apb_rsp.pready)
  else $error("hdq_ctrl_apb: access not answered after one wait state");

  a_ready_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp.pready |=> !apb_rsp.pready)
  else $error("hdq_ctrl_apb: PREADY held for two cycles");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_rsp.pslverr |-> apb_rsp.pready)
  else $error("hdq_ctrl_apb: PSLVERR without PREADY");

  a_data_with_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_rsp.prdata != '0 |-> apb_rsp.pready && !apb_req.pwrite && !apb_rsp.pslverr)
  else $error("hdq_ctrl_apb: PRDATA driven outside a read answer");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_req.psel && apb_req.penable && !apb_rsp.pready |=> $stable(
      {apb_req.paddr, apb_req.pwrite, apb_req.pwdata, apb_req.pstrb}
  ))
  else $error("hdq_ctrl_apb: APB request changed before PREADY");

  a_write_in_answer :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> apb_rsp.pready && apb_req.pwrite)
  else $error("hdq_ctrl_apb: register write outside the answer of a write access");

  // Judged from the register file's decode inputs, apart from decode_error
  a_refused_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode && access_pwrite && (decode_kind == KIND_NONE || decode_kind == KIND_READ_ONLY ||
      decode_kind == KIND_COUNTER || (decode_kind == KIND_SHADOW && !decode_legal) ||
      (decode_kind == KIND_WRITE_ONLY && decode_refused)) |=> !write && apb_rsp.pslverr)
  else $error("hdq_ctrl_apb: a refused write was taken or not answered with PSLVERR");

  a_deferred_requested :
  assert property (@(posedge clk) disable iff (!rst_n) deferred_valid |-> state == APB_DEFERRED)
  else $error("hdq_ctrl_apb: deferred read data without a request");

  a_respond_ready :
  assert property (@(posedge clk) disable iff (!rst_n) state == APB_RESPOND |-> apb_rsp.pready)
  else $error("hdq_ctrl_apb: response state without PREADY");
`endif

endmodule
