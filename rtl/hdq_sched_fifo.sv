// Small FIFO in flops, for the admission staging and the events dequeued ahead
module hdq_sched_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter type item_t = logic [63:0],
    localparam int unsigned PtrWidth = $clog2(DEPTH),
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic                   push,
    input  item_t                  push_item,
    input  logic                   pop,
    output item_t                  head,
    output logic                   empty,
    output logic                   full,
    output logic  [CountWidth-1:0] count
);

  localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(DEPTH - 1);

  // Storage is a power of two deep, so every pointer value names a slot
  localparam int unsigned Slots = 1 << PtrWidth;

  item_t                slots     [Slots];
  logic  [PtrWidth-1:0] read_ptr;
  logic  [PtrWidth-1:0] write_ptr;

  assign empty = count == '0;
  assign full  = count == CountWidth'(DEPTH);
  assign head  = slots[read_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else if (clear) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LastSlot) ? '0 : write_ptr + PtrWidth'(1);
      end
      if (pop) begin
        read_ptr <= (read_ptr == LastSlot) ? '0 : read_ptr + PtrWidth'(1);
      end
      count <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push && !clear) begin
      slots[write_ptr] <= push_item;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !clear |-> !full || pop)
  else $error("hdq_sched_fifo: push into a full FIFO");
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !clear |-> !empty)
  else $error("hdq_sched_fifo: pop from an empty FIFO");
`endif

endmodule
