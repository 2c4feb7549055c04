// FIFO checker

module ill_fifo_checker #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic aresetn,
    input logic flush,
    input logic s_valid,
    input logic s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic m_valid,
    input logic m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit USE_FLOPS = (WIDTH * DEPTH <= FLOP_MAX_BITS);

  logic push;
  logic pop;
  logic full;
  logic empty;

  assign push  = s_valid && s_ready;
  assign pop   = m_valid && m_ready;
  assign full  = (int'(count) == DEPTH);
  assign empty = (count == '0);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!aresetn);

  // Occupancy
  count_in_range :
  assert property (int'(count) <= DEPTH)
  else $error("%m: count %0d exceeds depth %0d", $sampled(count), DEPTH);

  no_push_when_full :
  assert property (full |-> !s_ready)
  else $error("%m: ready while full");

  no_pop_when_empty :
  assert property (empty |-> !m_valid)
  else $error("%m: valid while empty");

  // Ready is low in the first cycle after reset
  ready_when_not_full :
  assert property ($past(aresetn) && !full |-> s_ready)
  else $error("%m: not ready with %0d of %0d entries", $sampled(count), DEPTH);

  // Count bookkeeping
  count_after_push :
  assert property (!flush && push && !pop |=> count == $past(count) + 1'b1)
  else $error("%m: count did not rise after a push");

  count_after_pop :
  assert property (!flush && pop && !push |=> count == $past(count) - 1'b1)
  else $error("%m: count did not fall after a pop");

  count_held :
  assert property (!flush && (push == pop) |=> $stable(count))
  else $error("%m: count changed without a transfer");

  flush_empties :
  assert property (flush |=> empty && !m_valid)
  else $error("%m: not empty after flush");

  // Output handshake
  ill_handshake_checker #(
      .DATA_W(WIDTH)
  ) u_output_handshake (
      .aclk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .valid(m_valid),
      .ready(m_ready),
      .data(m_data)
  );

  // Fall-through
  push_to_empty_output :
  assert property (push && !flush && empty |=> m_valid && (m_data === $past(s_data)))
  else $error("%m: word pushed into an empty queue did not reach the output");

  // Scoreboard of the words held, in push order
  logic [WIDTH-1:0] model[$];
  logic model_empty;
  logic [WIDTH-1:0] model_head;
  int model_words;
  int ready_run;

  always_comb begin
    model_words = model.size();
    model_empty = (model_words == 0);
    model_head  = model_empty ? '0 : model[0];
  end

  always_ff @(posedge clk) begin
    if (!aresetn || flush) begin
      model.delete();
    end else begin
      if (pop && !model_empty) begin
        void'(model.pop_front());
      end
      if (push) begin
        model.push_back(s_data);
      end
    end
  end

  // Count cycles of a ready consumer with nothing pushed
  always_ff @(posedge clk) begin
    if (!aresetn || flush || !m_ready || push) begin
      ready_run <= 0;
    end else if (ready_run <= DEPTH) begin
      ready_run <= ready_run + 1;
    end
  end

  count_matches :
  assert property (int'(count) == model_words)
  else $error("%m: count %0d with %0d words pushed and not popped", $sampled(count), $sampled(model_words));

  no_phantom_word :
  assert property (m_valid |-> !model_empty)
  else $error("%m: valid with no word held");

  order_kept :
  assert property (pop |-> (m_data === model_head))
  else $error("%m: popped %h, expected %h", $sampled(m_data), $sampled(model_head));

  drains_within_depth :
  assert property ((ready_run >= DEPTH) |-> empty)
  else $error("%m: %0d words left after %0d cycles of a ready consumer", $sampled(count), $sampled(ready_run));

  // Flop storage shows every entry it holds
  if (USE_FLOPS) begin : g_flops
    valid_matches_count :
    assert property (m_valid == !empty)
    else $error("%m: valid disagrees with count %0d", $sampled(count));
  end

endmodule
