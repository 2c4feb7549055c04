// FIFO proof harness

module ill_fifo_formal #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4,
    parameter bit COLOUR = 1'b0
) (
    input logic clk,
    input logic aresetn,
    input logic flush,
    input logic s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic m_ready,
    input logic pick
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int RUN_W = $clog2(DEPTH + 2);

  logic s_ready;
  logic m_valid;
  logic [WIDTH-1:0] m_data;
  logic [COUNT_W-1:0] count;

  ill_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk(clk),
      .aresetn(aresetn),
      .flush(flush),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data(s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data(m_data),
      .count(count)
  );

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (!aresetn);
    end
  end

  // Count the words and follow one chosen word through the queue
  logic [COUNT_W-1:0] words;
  logic watch_valid;
  logic [WIDTH-1:0] watch_data;
  logic [COUNT_W-1:0] watch_ahead;
  logic [RUN_W-1:0] ready_run;

  always_ff @(posedge clk) begin
    if (!aresetn || flush) begin
      words <= '0;
      watch_valid <= 1'b0;
    end else begin
      words <= words + COUNT_W'(push) - COUNT_W'(pop);
      if (watch_valid && pop) begin
        if (watch_ahead == '0) begin
          watch_valid <= 1'b0;
        end else begin
          watch_ahead <= watch_ahead - 1'b1;
        end
      end
      if (!watch_valid && push && pick) begin
        watch_valid <= 1'b1;
        watch_data  <= s_data;
        watch_ahead <= words - COUNT_W'(pop);
      end
    end
  end

  // Count cycles of a ready consumer with nothing pushed
  always_ff @(posedge clk) begin
    if (!aresetn || flush || !m_ready || push) begin
      ready_run <= '0;
    end else if (int'(ready_run) <= DEPTH) begin
      ready_run <= ready_run + 1'b1;
    end
  end

  // The FIFO moves every bit on a lane of its own, so with COLOUR set only bit 0 is followed. The
  // chosen word carries a one there and every other word a zero, which catches any loss,
  // duplication or reordering while the other bits fall out of the proof.
  always_comb begin
    if (COLOUR && started) begin
      assume (s_data[0] == (pick && !watch_valid));
    end
  end

  // Ready comes one cycle after reset
  logic running;

  always_ff @(posedge clk) running <= aresetn;

  // Properties, checked out of reset
  always_comb begin
    if (started && aresetn) begin
      count_matches : assert (count == words);
      count_in_range : assert (int'(count) <= DEPTH);
      no_phantom_word : assert (!m_valid || (words != '0));
      watch_inside : assert (!watch_valid || (watch_ahead < words));
      order_kept : assert (!(pop && watch_valid && (watch_ahead == '0)) || (COLOUR ? m_data[0] : (m_data == watch_data)));
      if (COLOUR) begin
        no_stray_word : assert (!(pop && !(watch_valid && (watch_ahead == '0))) || !m_data[0]);
      end
      drains_within_depth : assert ((int'(ready_run) < DEPTH) || (count == '0));
      if (running) begin
        ready_when_not_full : assert (s_ready == (int'(count) != DEPTH));
      end
    end
  end

  // Reachability of the cases the proof is about
  logic was_full;

  always_ff @(posedge clk) begin
    if (!aresetn) begin
      was_full <= 1'b0;
    end else if (int'(count) == DEPTH) begin
      was_full <= 1'b1;
    end
  end

  always_comb begin
    if (started && aresetn) begin
      watched_after_full : cover (pop && watch_valid && (watch_ahead == '0) && was_full);
      flush_while_holding : cover (flush && (int'(count) > 1));
      drained : cover ((int'(ready_run) == DEPTH) && was_full);
    end
  end

endmodule
