// Register slice with skid buffer

module ill_skid #(
    parameter WIDTH = 32
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,
    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg m_valid_reg;
  reg m_valid_next;
  reg [WIDTH-1:0] m_data_reg;
  reg skid_valid_reg;
  reg skid_valid_next;
  reg [WIDTH-1:0] skid_data_reg;
  reg s_ready_reg;

  wire push = s_valid && s_ready_reg;
  wire output_free = !m_valid_reg || m_ready;

  // Refill the output from the skid word first, then from the input. A push
  // in a flush cycle is dropped.
  always @(*) begin
    m_valid_next = m_valid_reg;
    skid_valid_next = skid_valid_reg;
    if (flush) begin
      m_valid_next = 1'b0;
      skid_valid_next = 1'b0;
    end else if (output_free) begin
      m_valid_next = skid_valid_reg || push;
      skid_valid_next = 1'b0;
    end else if (push) begin
      skid_valid_next = 1'b1;
    end
  end

  // Hold ready low through reset so nothing is accepted while in reset.
  always @(posedge clk) begin
    if (!aresetn) begin
      m_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      s_ready_reg <= 1'b0;
    end else begin
      m_valid_reg <= m_valid_next;
      skid_valid_reg <= skid_valid_next;
      s_ready_reg <= !skid_valid_next;
    end
  end

  // Move the data
  always @(posedge clk) begin
    if (output_free) begin
      if (skid_valid_reg) begin
        m_data_reg <= skid_data_reg;
      end else if (push) begin
        m_data_reg <= s_data;
      end
    end else if (push) begin
      skid_data_reg <= s_data;
    end
  end

  assign s_ready = s_ready_reg;
  assign m_valid = m_valid_reg;
  assign m_data  = m_data_reg;

endmodule
