// Synchronous FIFO

module ill_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,
    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = (WIDTH * DEPTH <= FLOP_MAX_BITS);
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH[COUNT_W-1:0];

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg s_ready_reg;
  reg s_ready_next;

  wire push = s_valid && s_ready_reg;
  wire pop = m_valid && m_ready;

  // Count entries and register the ready. A push in a flush cycle is dropped.
  always @(*) begin
    count_next = count_reg;
    if (flush) begin
      count_next = {COUNT_W{1'b0}};
    end else if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
    s_ready_next = (count_next != COUNT_FULL);
  end

  // Hold ready low through reset so nothing is accepted while in reset.
  always @(posedge clk) begin
    if (!aresetn) begin
      count_reg   <= {COUNT_W{1'b0}};
      s_ready_reg <= 1'b0;
    end else begin
      count_reg   <= count_next;
      s_ready_reg <= s_ready_next;
    end
  end

  assign s_ready = s_ready_reg;
  assign count   = count_reg;

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [ADDR_W-1:0] write_ptr_reg;
      reg [ADDR_W-1:0] read_ptr_reg;

      // Advance the pointers
      always @(posedge clk) begin
        if (!aresetn || flush) begin
          write_ptr_reg <= {ADDR_W{1'b0}};
          read_ptr_reg  <= {ADDR_W{1'b0}};
        end else begin
          if (push) begin
            write_ptr_reg <= write_ptr_reg + 1'b1;
          end
          if (pop) begin
            read_ptr_reg <= read_ptr_reg + 1'b1;
          end
        end
      end

      // Store the pushed word
      always @(posedge clk) begin
        if (push) begin
          mem_reg[write_ptr_reg] <= s_data;
        end
      end

      assign m_valid = (count_reg != {COUNT_W{1'b0}});
      assign m_data  = mem_reg[read_ptr_reg];

    end else begin : g_ram
      // The RAM has a one-cycle read, so the head of the queue is prefetched
      // into a two-word output buffer. A push into an empty queue bypasses
      // the RAM and lands in the buffer directly.
      localparam BUFFER_W = 2;
      localparam [BUFFER_W-1:0] BUFFER_EMPTY = 2'd0;
      localparam [BUFFER_W-1:0] BUFFER_ONE = 2'd1;
      localparam [BUFFER_W-1:0] BUFFER_FULL = 2'd2;

      reg [ADDR_W-1:0] write_ptr_reg;
      reg [ADDR_W-1:0] read_ptr_reg;
      reg [COUNT_W-1:0] ram_count_reg;
      reg [COUNT_W-1:0] ram_count_next;
      reg read_pending_reg;
      reg [BUFFER_W-1:0] buffer_count_reg;
      reg [BUFFER_W-1:0] buffer_count_next;
      reg [WIDTH-1:0] head_data_reg;
      reg [WIDTH-1:0] next_data_reg;

      wire [WIDTH-1:0] ram_rdata;
      wire [BUFFER_W-1:0] buffer_kept = buffer_count_reg - {1'b0, pop};
      wire ram_empty = (ram_count_reg == {COUNT_W{1'b0}});
      wire [BUFFER_W-1:0] buffer_claimed = buffer_kept + {1'b0, read_pending_reg};
      wire ram_read = !ram_empty && (buffer_claimed != BUFFER_FULL);
      wire bypass = push && ram_empty && !read_pending_reg && (buffer_kept != BUFFER_FULL);
      wire ram_write = push && !bypass;
      wire buffer_load = read_pending_reg || bypass;
      wire [WIDTH-1:0] buffer_load_data = read_pending_reg ? ram_rdata : s_data;

      // Track words held in the RAM and in the buffer
      always @(*) begin
        ram_count_next = ram_count_reg;
        if (ram_write && !ram_read) begin
          ram_count_next = ram_count_reg + 1'b1;
        end else if (ram_read && !ram_write) begin
          ram_count_next = ram_count_reg - 1'b1;
        end
        buffer_count_next = buffer_kept + {1'b0, buffer_load};
      end

      always @(posedge clk) begin
        if (!aresetn || flush) begin
          write_ptr_reg <= {ADDR_W{1'b0}};
          read_ptr_reg <= {ADDR_W{1'b0}};
          ram_count_reg <= {COUNT_W{1'b0}};
          read_pending_reg <= 1'b0;
          buffer_count_reg <= BUFFER_EMPTY;
        end else begin
          if (ram_write) begin
            write_ptr_reg <= write_ptr_reg + 1'b1;
          end
          if (ram_read) begin
            read_ptr_reg <= read_ptr_reg + 1'b1;
          end
          ram_count_reg <= ram_count_next;
          read_pending_reg <= ram_read;
          buffer_count_reg <= buffer_count_next;
        end
      end

      // Shift the output buffer
      always @(posedge clk) begin
        if (pop && (buffer_count_reg == BUFFER_FULL)) begin
          head_data_reg <= next_data_reg;
        end else if (buffer_load && (buffer_kept == BUFFER_EMPTY)) begin
          head_data_reg <= buffer_load_data;
        end
        if (buffer_load && (buffer_kept == BUFFER_ONE)) begin
          next_data_reg <= buffer_load_data;
        end
      end

      ill_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk(clk),
          .we(ram_write),
          .waddr(write_ptr_reg),
          .wdata(s_data),
          .re(ram_read),
          .raddr(read_ptr_reg),
          .rdata(ram_rdata)
      );

      assign m_valid = (buffer_count_reg != BUFFER_EMPTY);
      assign m_data  = head_data_reg;
    end
  endgenerate

endmodule
