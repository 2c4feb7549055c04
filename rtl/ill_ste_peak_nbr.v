// Peak neighbour reader

`include "ill_ste_defs.vh"

module ill_ste_peak_nbr #(
    parameter SEQ_W  = 3,
    parameter SLOT_W = 2,
    parameter KTAG_W = 3
) (
    input wire clk,
    input wire aresetn,
    input wire flush,
    input wire s_event_valid,
    output wire s_event_ready,
    input wire s_event_kernel_last,
    input wire [`ILL_LAG_L_W-1:0] s_event_row_lag,
    input wire [SLOT_W-1:0] s_event_slot,
    input wire [KTAG_W-1:0] s_event_ktag,
    input wire s_event_legal,
    input wire [`ILL_LAG_A_W-1:0] s_event_lag_a,
    input wire [`ILL_LAG_L_W-1:0] s_event_lag_l,
    input wire [`ILL_ACC_W-1:0] s_event_corr,
    input wire [`ILL_ACC_W-1:0] s_event_energy,
    input wire s_kernel_valid,
    output wire s_kernel_ready,
    input wire [`ILL_KS_W-1:0] s_kernel_data,
    input wire [`ILL_ACC_W-1:0] s_kernel_energy,
    output wire read_valid,
    output wire [SLOT_W-1:0] read_slot,
    output wire [`ILL_LAG_A_W-1:0] read_offset,
    output wire [KTAG_W-1:0] read_ktag,
    output wire [`ILL_LAG_L_W-1:0] read_lag_l,
    input wire [2*`ILL_ACC_W-1:0] read_data,
    output wire [SEQ_W-1:0] release_seq,
    output wire m_record_valid,
    input wire m_record_ready,
    output wire [`ILL_KERNEL_IDX_W-1:0] m_record_index,
    output wire [`ILL_CENTRE_A_W-1:0] m_record_centre_a,
    output wire [`ILL_CENTRE_L_W-1:0] m_record_centre_l,
    output wire [`ILL_ACC_W-1:0] m_record_kernel_energy,
    output wire m_record_has_peak,
    output wire [`ILL_LAG_A_W-1:0] m_record_lag_a,
    output wire [`ILL_LAG_L_W-1:0] m_record_lag_l,
    output wire [5*`ILL_ACC_W-1:0] m_record_corr,
    output wire [5*`ILL_ACC_W-1:0] m_record_energy,
    output wire m_record_fit_ax,
    output wire m_record_fit_lat,
    output wire m_record_zero,
    output wire m_record_edge
);

  localparam ACC_W = `ILL_ACC_W;
  localparam ENTRY_W = 2 * ACC_W;
  localparam LAG_A_W = `ILL_LAG_A_W;
  localparam LAG_L_W = `ILL_LAG_L_W;

  // Neighbours, in the order they are read. The lateral minus row is the
  // oldest, so it is read first and its slot frees soonest.
  localparam NEIGHBOURS = 4;
  localparam NB_INDEX_W = 2;
  localparam [NB_INDEX_W-1:0] NB_LAT_MINUS = 2'd0;
  localparam [NB_INDEX_W-1:0] NB_AX_MINUS = 2'd1;
  localparam [NB_INDEX_W-1:0] NB_AX_PLUS = 2'd2;
  localparam [NB_INDEX_W-1:0] NB_LAT_PLUS = 2'd3;

  // States
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_READ = 2'd1;
  localparam [STATE_W-1:0] ST_SETTLE = 2'd2;
  localparam [STATE_W-1:0] ST_RECORD = 2'd3;

  reg [STATE_W-1:0] state_reg;
  reg [NEIGHBOURS-1:0] pending_reg;
  reg [SLOT_W-1:0] row_slot_reg;
  reg [LAG_A_W-1:0] offset_reg;
  reg [SEQ_W-1:0] release_seq_reg;
  reg capture_valid_reg;
  reg [NB_INDEX_W-1:0] capture_index_reg;
  reg [ENTRY_W-1:0] neighbour_reg[0:NEIGHBOURS-1];

  // Record register
  reg record_valid_reg;
  reg [`ILL_KERNEL_IDX_W-1:0] record_index_reg;
  reg [`ILL_CENTRE_A_W-1:0] record_centre_a_reg;
  reg [`ILL_CENTRE_L_W-1:0] record_centre_l_reg;
  reg [ACC_W-1:0] record_kernel_energy_reg;
  reg record_has_peak_reg;
  reg [LAG_A_W-1:0] record_lag_a_reg;
  reg [LAG_L_W-1:0] record_lag_l_reg;
  reg [5*ACC_W-1:0] record_corr_reg;
  reg [5*ACC_W-1:0] record_energy_reg;
  reg record_fit_ax_reg;
  reg record_fit_lat_reg;
  reg record_zero_reg;
  reg record_edge_reg;

  wire [LAG_A_W-1:0] a_lo = s_kernel_data[`ILL_KS_A_LO];
  wire [LAG_A_W-1:0] a_hi = s_kernel_data[`ILL_KS_A_HI];
  wire [LAG_L_W-1:0] l_lo = s_kernel_data[`ILL_KS_L_LO];
  wire [LAG_L_W-1:0] l_hi = s_kernel_data[`ILL_KS_L_HI];
  wire head_valid = s_event_valid && s_kernel_valid;

  // Classify the kernel and its best lag
  wire empty = s_kernel_data[`ILL_KS_EMPTY] || !s_event_legal;
  wire zero = (s_kernel_energy == {ACC_W{1'b0}});
  wire has_peak = !empty && !zero;
  wire fit_ax = has_peak && (s_event_lag_a != a_lo) && (s_event_lag_a != a_hi);
  wire fit_lat = has_peak && (s_event_lag_l != l_lo) && (s_event_lag_l != l_hi);
  wire on_edge = empty || (!zero && !(fit_ax && fit_lat));

  // The best lag's neighbours are read once its lateral plus row is
  // complete, or when its kernel ends.
  wire best_behind = (s_event_lag_l == s_event_row_lag - 1'b1);
  wire best_on_row = (s_event_lag_l == s_event_row_lag);
  wire need_reads = has_peak && (best_behind || (s_event_kernel_last && best_on_row));
  wire [NEIGHBOURS-1:0] reads = {
    need_reads && fit_lat, need_reads && fit_ax, need_reads && fit_ax, need_reads && fit_lat
  };

  // Pick the next read
  reg [NB_INDEX_W-1:0] read_index;
  reg [SLOT_W-1:0] read_slot_pick;
  reg [LAG_A_W-1:0] read_offset_pick;
  reg [LAG_L_W-1:0] read_lag_pick;
  reg [NEIGHBOURS-1:0] pending_next;

  always @(*) begin
    if (pending_reg[NB_LAT_MINUS]) begin
      read_index = NB_LAT_MINUS;
    end else if (pending_reg[NB_AX_MINUS]) begin
      read_index = NB_AX_MINUS;
    end else if (pending_reg[NB_AX_PLUS]) begin
      read_index = NB_AX_PLUS;
    end else begin
      read_index = NB_LAT_PLUS;
    end
    pending_next = pending_reg;
    pending_next[read_index] = 1'b0;
    read_slot_pick = row_slot_reg;
    read_offset_pick = offset_reg;
    read_lag_pick = s_event_lag_l;
    case (read_index)
      NB_LAT_MINUS: begin
        read_slot_pick = row_slot_reg - 1'b1;
        read_lag_pick  = s_event_lag_l - 1'b1;
      end
      NB_AX_MINUS: read_offset_pick = offset_reg - 1'b1;
      NB_AX_PLUS:  read_offset_pick = offset_reg + 1'b1;
      default: begin
        read_slot_pick = row_slot_reg + 1'b1;
        read_lag_pick  = s_event_lag_l + 1'b1;
      end
    endcase
  end

  wire record_free = !record_valid_reg || m_record_ready;
  wire idle_pop = (state_reg == ST_IDLE) && head_valid && (reads == {NEIGHBOURS{1'b0}}) && !s_event_kernel_last;
  wire read_done = (state_reg == ST_READ) && (pending_next == {NEIGHBOURS{1'b0}});
  wire read_pop = read_done && !s_event_kernel_last;
  wire record_load = (state_reg == ST_RECORD) && record_free;
  wire event_pop = idle_pop || read_pop || record_load;

  // An event no longer needs rows two or more behind its own once its
  // lateral minus row is read, or at once when it reads no such row.
  wire idle_release = (state_reg == ST_IDLE) && head_valid && !reads[NB_LAT_MINUS];
  wire read_release = read_valid && (read_index == NB_LAT_MINUS);

  // Walk one event
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      state_reg <= ST_IDLE;
      pending_reg <= {NEIGHBOURS{1'b0}};
      release_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (head_valid) begin
            pending_reg <= reads;
            if (reads != {NEIGHBOURS{1'b0}}) begin
              state_reg <= ST_READ;
            end else if (s_event_kernel_last) begin
              state_reg <= ST_RECORD;
            end
          end
        end
        ST_READ: begin
          pending_reg <= pending_next;
          if (read_done) begin
            state_reg <= s_event_kernel_last ? ST_SETTLE : ST_IDLE;
          end
        end
        ST_SETTLE: begin
          state_reg <= ST_RECORD;
        end
        default: begin
          if (record_free) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
      if (idle_release || read_release) begin
        release_seq_reg <= release_seq_reg + 1'b1;
      end
    end
  end

  // Locate the best lag's row and axial offset
  always @(posedge clk) begin
    if ((state_reg == ST_IDLE) && head_valid) begin
      row_slot_reg <= best_behind ? (s_event_slot - 1'b1) : s_event_slot;
      offset_reg   <= s_event_lag_a - a_lo;
    end
  end

  // Capture the read data
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      capture_valid_reg <= 1'b0;
    end else begin
      capture_valid_reg <= read_valid;
    end
  end

  always @(posedge clk) begin
    if (read_valid) begin
      capture_index_reg <= read_index;
    end
    if (capture_valid_reg) begin
      neighbour_reg[capture_index_reg] <= read_data;
    end
  end

  // Build the kernel record
  always @(posedge clk) begin
    if (!aresetn || flush) begin
      record_valid_reg <= 1'b0;
    end else if (record_load) begin
      record_valid_reg <= 1'b1;
    end else if (m_record_ready) begin
      record_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (record_load) begin
      record_index_reg <= s_kernel_data[`ILL_KS_INDEX];
      record_centre_a_reg <= s_kernel_data[`ILL_KS_CENTRE_A];
      record_centre_l_reg <= s_kernel_data[`ILL_KS_CENTRE_L];
      record_kernel_energy_reg <= s_kernel_energy;
      record_has_peak_reg <= has_peak;
      record_lag_a_reg <= has_peak ? s_event_lag_a : {LAG_A_W{1'b0}};
      record_lag_l_reg <= has_peak ? s_event_lag_l : {LAG_L_W{1'b0}};
      record_corr_reg <= {
        neighbour_reg[NB_LAT_PLUS][ENTRY_W-1:ACC_W],
        neighbour_reg[NB_LAT_MINUS][ENTRY_W-1:ACC_W],
        neighbour_reg[NB_AX_PLUS][ENTRY_W-1:ACC_W],
        neighbour_reg[NB_AX_MINUS][ENTRY_W-1:ACC_W],
        s_event_corr
      };
      record_energy_reg <= {
        neighbour_reg[NB_LAT_PLUS][ACC_W-1:0],
        neighbour_reg[NB_LAT_MINUS][ACC_W-1:0],
        neighbour_reg[NB_AX_PLUS][ACC_W-1:0],
        neighbour_reg[NB_AX_MINUS][ACC_W-1:0],
        s_event_energy
      };
      record_fit_ax_reg <= fit_ax;
      record_fit_lat_reg <= fit_lat;
      record_zero_reg <= zero;
      record_edge_reg <= on_edge;
    end
  end

  assign s_event_ready = event_pop;
  assign s_kernel_ready = record_load;
  assign read_valid = (state_reg == ST_READ);
  assign read_slot = read_slot_pick;
  assign read_offset = read_offset_pick;
  assign read_ktag = s_event_ktag;
  assign read_lag_l = read_lag_pick;
  assign release_seq = release_seq_reg;
  assign m_record_valid = record_valid_reg;
  assign m_record_index = record_index_reg;
  assign m_record_centre_a = record_centre_a_reg;
  assign m_record_centre_l = record_centre_l_reg;
  assign m_record_kernel_energy = record_kernel_energy_reg;
  assign m_record_has_peak = record_has_peak_reg;
  assign m_record_lag_a = record_lag_a_reg;
  assign m_record_lag_l = record_lag_l_reg;
  assign m_record_corr = record_corr_reg;
  assign m_record_energy = record_energy_reg;
  assign m_record_fit_ax = record_fit_ax_reg;
  assign m_record_fit_lat = record_fit_lat_reg;
  assign m_record_zero = record_zero_reg;
  assign m_record_edge = record_edge_reg;

endmodule
