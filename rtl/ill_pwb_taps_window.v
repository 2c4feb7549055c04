// Beamformer channel sample window

`include "ill_pwb_defs.vh"

module ill_pwb_taps_window (
    input wire aclk,
    input wire aresetn,
    input wire flush,
    input wire row_valid,
    input wire row_start,
    input wire [`ILL_PWB_TAPS_WORD_W-1:0] target,
    input wire [1:0] need,
    input wire live,
    input wire grant,
    input wire land_valid,
    input wire [1:0] land_word,
    input wire [`ILL_PWB_WORD_W-1:0] land_data,
    output wire ready,
    output wire seek,
    output wire request_valid,
    output wire request_high,
    output wire [`ILL_PWB_WORD_IDX_W-1:0] request_word,
    output wire [`ILL_PWB_TAPS_WINDOW_SAMPLES*`ILL_PWB_SAMPLE_W-1:0] window
);

  localparam WORD_W = `ILL_PWB_TAPS_WORD_W;
  localparam DATA_W = `ILL_PWB_WORD_W;
  localparam ROLES = `ILL_PWB_TAPS_ROLES;
  localparam WORD_IDX_W = `ILL_PWB_WORD_IDX_W;

  // Roles: the word at the base, the word after it, and the word ahead
  localparam [1:0] ROLE_BASE = 2'd0;
  localparam [1:0] ROLE_NEXT = 2'd1;
  localparam [1:0] ROLE_AHEAD = 2'd2;

  reg [WORD_W-1:0] base_reg;
  reg [ROLES-1:0] have_reg;
  reg [ROLES-1:0] asked_reg;
  reg [DATA_W-1:0] slot0_reg;
  reg [DATA_W-1:0] slot1_reg;
  reg [DATA_W-1:0] ahead_reg;

  reg [ROLES-1:0] have_next;
  reg [ROLES-1:0] asked_next;
  reg [ROLES-1:0] landed;
  reg [ROLES-1:0] granted;

  wire [1:0] request_role;

  // Move the window
  wire stays = (target == base_reg);
  wire steps = (target == base_reg + 1'b1);
  assign seek = row_valid && (row_start || (!stays && !steps));
  wire advance = row_valid && !row_start && steps;

  // Place the landing word by its distance from the base
  wire [1:0] land_role = land_word - base_reg[1:0];

  always @(*) begin
    landed  = {ROLES{1'b0}};
    granted = {ROLES{1'b0}};
    if (land_valid && (land_role != 2'd3)) begin
      landed[land_role] = 1'b1;
    end
    if (grant) begin
      granted[request_role] = 1'b1;
    end
  end

  wire [ROLES-1:0] have_now = have_reg | landed;
  wire [ROLES-1:0] asked_now = asked_reg | granted;

  // Shift the roles down one word on an advance
  always @(*) begin
    if (seek) begin
      have_next  = {ROLES{1'b0}};
      asked_next = {ROLES{1'b0}};
    end else if (advance) begin
      have_next  = {1'b0, have_now[ROLES-1:1]};
      asked_next = {1'b0, asked_now[ROLES-1:1]};
    end else begin
      have_next  = have_now;
      asked_next = asked_now;
    end
  end

  always @(posedge aclk) begin
    if (!aresetn || flush) begin
      have_reg  <= {ROLES{1'b0}};
      asked_reg <= {ROLES{1'b0}};
    end else begin
      have_reg  <= have_next;
      asked_reg <= asked_next;
    end
  end

  always @(posedge aclk) begin
    if (seek || advance) begin
      base_reg <= target;
    end
  end

  // Check the words the row needs after the move
  assign ready = (!need[0] || have_next[0]) && (!need[1] || have_next[1]);

  // Store landing words by parity, and the word ahead aside until the base
  // passes. A landing base word is dropped by an advance.
  wire land_keep = land_valid && !seek && (land_role != 2'd3);
  wire land_slot = land_keep && ((land_role == ROLE_NEXT) ||
      ((land_role == ROLE_BASE) && !advance) || ((land_role == ROLE_AHEAD) && advance));
  wire land_ahead = land_keep && !advance && (land_role == ROLE_AHEAD);
  wire move_ahead = advance && have_reg[ROLE_AHEAD];

  always @(posedge aclk) begin
    if (move_ahead && !base_reg[0]) begin
      slot0_reg <= ahead_reg;
    end else if (land_slot && !land_word[0]) begin
      slot0_reg <= land_data;
    end
    if (move_ahead && base_reg[0]) begin
      slot1_reg <= ahead_reg;
    end else if (land_slot && land_word[0]) begin
      slot1_reg <= land_data;
    end
    if (land_ahead) begin
      ahead_reg <= land_data;
    end
  end

  // Ask for the lowest word not yet asked for
  assign request_valid = !(&asked_reg);
  assign request_role = !asked_reg[ROLE_BASE] ? ROLE_BASE :
      !asked_reg[ROLE_NEXT] ? ROLE_NEXT : ROLE_AHEAD;
  assign request_high = live && !(asked_reg[ROLE_BASE] && asked_reg[ROLE_NEXT]);
  assign request_word = base_reg[WORD_IDX_W-1:0] + {{(WORD_IDX_W - 2) {1'b0}}, request_role};

  assign window = {slot1_reg, slot0_reg};

endmodule
