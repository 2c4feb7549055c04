// Beamformer channel buffer

`include "ill_pwb_defs.vh"

module ill_pwb_chbuf (
    input wire aclk,
    input wire aresetn,
    input wire s_chw_valid,
    input wire s_chw_half,
    input wire [`ILL_PWB_CHANNEL_W-1:0] s_chw_channel,
    input wire [`ILL_PWB_WORD_IDX_W-1:0] s_chw_word,
    input wire [`ILL_PWB_WORD_W-1:0] s_chw_data,
    input wire rd_half,
    input wire [`ILL_PWB_BANKS-1:0] rd_en,
    input wire [`ILL_PWB_BANKS*`ILL_PWB_BANK_ADDR_W-1:0] rd_addr,
    output wire [`ILL_PWB_BANKS*`ILL_PWB_WORD_W-1:0] rd_data
);

  localparam WORD_W = `ILL_PWB_WORD_W;
  localparam BANKS = `ILL_PWB_BANKS;
  localparam BANK_W = $clog2(BANKS);
  localparam ADDR_W = `ILL_PWB_BANK_ADDR_W;
  localparam DEPTH = `ILL_PWB_BANK_DEPTH;
  localparam CHANNEL_W = `ILL_PWB_CHANNEL_W;
  localparam HALVES = 2;

  reg read_half_reg;

  // Bank and address of the fill word
  wire [BANK_W-1:0] write_bank = s_chw_channel[BANK_W-1:0];
  wire [ADDR_W-1:0] write_addr = {s_chw_channel[CHANNEL_W-1:BANK_W], s_chw_word};

  wire [HALVES*BANKS*WORD_W-1:0] bank_data;

  // Remember the half of the read for the output select
  always @(posedge aclk) begin
    if (!aresetn) begin
      read_half_reg <= 1'b0;
    end else if (|rd_en) begin
      read_half_reg <= rd_half;
    end
  end

  genvar half;
  genvar bank;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        // A fill write and a read never meet in one bank of one half, so
        // the write simply takes the port.
        wire write_hit = s_chw_valid && (s_chw_half == half) && (write_bank == bank);
        wire read_hit = rd_en[bank] && (rd_half == half);
        wire [ADDR_W-1:0] addr = write_hit ? write_addr : rd_addr[bank*ADDR_W+:ADDR_W];

        ill_ram_sp #(
            .WIDTH(WORD_W),
            .DEPTH(DEPTH)
        ) u_ram (
            .clk(aclk),
            .ce(write_hit || read_hit),
            .we(write_hit),
            .addr(addr),
            .wdata(s_chw_data),
            .rdata(bank_data[(half*BANKS+bank)*WORD_W+:WORD_W])
        );
      end
    end

    // Select the half that was read
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_select
      assign rd_data[bank*WORD_W+:WORD_W] = read_half_reg ?
          bank_data[(BANKS+bank)*WORD_W+:WORD_W] : bank_data[bank*WORD_W+:WORD_W];
    end
  endgenerate

endmodule
