// APB4 master, included in the testbench scope

logic [31:0] apb_last_rdata;
logic apb_last_slverr;
longint unsigned apb_setup_cycle;
longint unsigned apb_last_cycle;
apb_master_t apb;
// edge at which the last FLUSH, SNAP_ARM or SNAP_ABORT written acts
longint unsigned command_act_edge = 0;

function automatic void kick();
  last_progress = cycle;
endfunction

task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, input logic [2:0] prot,
                            output logic [31:0] rdata, output logic slverr);
  apb.transfer(write, addr, wdata, strb, prot, rdata, slverr);
  apb_setup_cycle = apb.setup_cycle;
  apb_last_cycle  = apb.done_cycle;
  apb_last_rdata  = rdata;
  apb_last_slverr = slverr;
  kick();
  if ($isunknown(slverr) || (!write && !slverr && $isunknown(rdata))) begin
    fail($sformatf("apb: unknown PRDATA or PSLVERR at address %03h", addr));
  end
  if (write) begin
    if (!slverr) track_write(addr, wdata, strb);
    if (!slverr && addr == CMD && strb[0] && (wdata & (FLUSH | SNAP_ARM | SNAP_ABORT)) != 0)
      command_act_edge = apb_last_cycle + 1;
    $fdisplay(inputs_log, "%0d APBW %03h %08h %1h %1h %0d", apb_last_cycle, addr, wdata, strb,
              prot, slverr);
  end else begin
    $fdisplay(inputs_log, "%0d APBR %03h %08h %0d", apb_last_cycle, addr, rdata, slverr);
  end
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hf);
  logic [31:0] unused;
  logic slverr;
  apb_transfer(1'b1, addr, data, strb, 3'b000, unused, slverr);
  if (slverr) fail($sformatf("apb: PSLVERR on write of %08h to %s", data, reg_name(addr)));
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
  logic slverr;
  apb_transfer(1'b0, addr, 32'h0, 4'h0, 3'b000, data, slverr);
  if (slverr) fail($sformatf("apb: PSLVERR on read of %s", reg_name(addr)));
endtask

// for the access tests, which expect PSLVERR on some addresses
task automatic apb_write_status(input logic [11:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, input logic [2:0] prot,
                                output logic slverr);
  logic [31:0] unused;
  apb_transfer(1'b1, addr, data, strb, prot, unused, slverr);
endtask

task automatic apb_read_status(input logic [11:0] addr, input logic [2:0] prot,
                               output logic [31:0] data, output logic slverr);
  apb_transfer(1'b0, addr, 32'h0, 4'h0, prot, data, slverr);
endtask
