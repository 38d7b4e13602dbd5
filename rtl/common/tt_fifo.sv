// Synchronous first-in first-out queue in flops with valid/ready on both sides.
module tt_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_data_i,

    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o,

    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  T                      storage_q   [DEPTH];
  logic [  $bits(T)-1:0] head;
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;

  // HANDSHAKE
  assign push_ready_o = count_q != FullCount;
  assign pop_valid_o  = count_q != '0;
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;
  assign count_o      = count_q;

  // HEAD SELECT
  // An AND-OR select keeps the read inside the array when DEPTH is not a power of two.
  always_comb begin
    head = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      head |= storage_q[i] & {$bits(T) {read_ptr_q == PtrWidth'(i)}};
    end
  end

  assign pop_data_o = T'(head);

  // POINTERS AND COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q == LastPtr ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q == LastPtr ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  // ASSERTIONS
  if (DEPTH < 1) begin : gen_depth_check
    $error("tt_fifo needs DEPTH of at least 1");
  end

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  assert property (int'(count_q) <= int'(DEPTH))
  else $error("count above depth");

  assert property (count_q == FullCount |-> !push_ready_o)
  else $error("push accepted while full");

  assert property (count_q == '0 |-> !pop_valid_o)
  else $error("pop offered while empty");

  assert property (pop_valid_o && !pop_ready_i |=> pop_valid_o)
  else $error("head withdrawn while waiting");

  assert property (pop_valid_o && !pop_ready_i |=> $stable(pop_data_o))
  else $error("head changed while waiting");

`ifndef SYNTHESIS
  // Order check against a queue of the accepted words.
  T expected_q[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q.delete();
    end else begin
      if (pop) begin
        assert (expected_q.size() != 0 && pop_data_o == expected_q[0])
        else $error("pop data out of order");
        if (expected_q.size() != 0) begin
          void'(expected_q.pop_front());
        end
      end
      if (push) begin
        expected_q.push_back(push_data_i);
      end
    end
  end
`endif

endmodule
