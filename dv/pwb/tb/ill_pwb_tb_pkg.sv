// Beamformer testbench types and model imports

`include "ill_pwb_defs.vh"

package ill_pwb_tb_pkg;

  // Memory behind the master
  import "DPI-C" function void pwb_tb_mem_clear();
  import "DPI-C" function void pwb_tb_mem_read_beat(
    input longint unsigned addr,
    output bit [127:0] data
  );
  import "DPI-C" function void pwb_tb_mem_write_beat(
    input longint unsigned addr,
    input bit [127:0] data,
    input bit [15:0] strb
  );
  import "DPI-C" function int unsigned pwb_tb_mem_read32(input longint unsigned addr);
  import "DPI-C" function void pwb_tb_mem_write32(
    input longint unsigned addr,
    input int unsigned value
  );
  import "DPI-C" function void pwb_tb_mem_fill_random(
    input longint unsigned addr,
    input longint unsigned bytes,
    input int seed
  );
  import "DPI-C" function void pwb_tb_mem_snapshot();

  // Channel data generator
  import "DPI-C" function void pwb_tb_chan_begin(
    input int seed,
    input int pitch16,
    input int samples,
    input int t0
  );
  import "DPI-C" function void pwb_tb_chan_angle(input real theta);
  import "DPI-C" function void pwb_tb_chan_shape(
    input real period,
    input real peak_fraction,
    input real snr_db
  );
  import "DPI-C" function void pwb_tb_chan_target(
    input real x,
    input real z,
    input real amplitude
  );
  import "DPI-C" function void pwb_tb_chan_speckle(
    input int count,
    input real x0,
    input real x1,
    input real z0,
    input real z1
  );
  import "DPI-C" function void pwb_tb_chan_plane(
    input real z,
    input real amplitude
  );
  import "DPI-C" function int pwb_tb_chan_write(
    input longint unsigned base,
    input int unsigned line_stride,
    input int unsigned angle_stride
  );
  import "DPI-C" function void pwb_tb_tx_fields(
    input real theta,
    input int pitch16,
    input int q,
    input int x_first16,
    output int origin,
    output int row_a,
    output int col_a
  );

  // Reference model and checks
  import "DPI-C" function int pwb_tb_job_add(input longint unsigned desc_addr);
  import "DPI-C" function int pwb_tb_job_code(input int job);
  import "DPI-C" function int unsigned pwb_tb_job_tag(input int job);
  import "DPI-C" function int pwb_tb_job_saturated(input int job);
  import "DPI-C" function int pwb_tb_job_bands(input int job);
  import "DPI-C" function int pwb_tb_job_band_rows(
    input int job,
    input int band
  );
  import "DPI-C" function int pwb_tb_job_passes(input int job);
  import "DPI-C" function int pwb_tb_job_pixel(
    input int job,
    input int column,
    input int row
  );
  import "DPI-C" function void pwb_tb_job_abort(input int job);
  import "DPI-C" function void pwb_tb_job_clear();
  import "DPI-C" function int pwb_tb_read_check(
    input longint unsigned addr,
    input int beats
  );
  import "DPI-C" function int pwb_tb_check_memory(input int limit);

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  localparam int DESC_WORDS = `ILL_PWB_DESC_BYTES / 4;
  localparam int MISMATCH_LIMIT = 10;
  localparam int MESSAGE_LIMIT = 20;

  // Failures and the cycle count, shared by every part of the testbench
  int unsigned failures = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string message);
    failures++;
    if (failures <= MESSAGE_LIMIT) $display("[%0d] FAIL: %s", cycle, message);
    if (failures == MESSAGE_LIMIT) $display("[%0d] further failures are counted, not printed", cycle);
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // Channel data kinds
  typedef enum {
    DATA_SPECKLE,
    DATA_POINTS,
    DATA_PLANE,
    DATA_NOISE,
    DATA_FULL_SCALE
  } data_kind_t;

  // One job: descriptor fields, placement and expected record
  class pwb_job;
    bit [31:0] tag;
    int angles = 1;
    int q = 1;
    int shift = 0;
    longint unsigned ch_base;
    int unsigned line_stride;
    int unsigned angle_stride;
    int samples = 512;
    int t0 = 0;
    int pitch16 = 32;
    int x_first16 = 0;
    int columns = 4;
    int first_row = 0;
    int rows = 16;
    int fnum16 = 24;
    int amin = 4;
    longint unsigned out_base;
    int unsigned out_stride;
    bit [7:0] apod[32];
    bit [31:0] origin[16];
    bit [31:0] row_a[16];
    bit [31:0] col_a[16];
    real theta[16];

    // Raw words written over the encoded fields, for illegal field values
    bit [31:0] raw_word[int];

    longint unsigned desc_addr;
    data_kind_t kind = DATA_SPECKLE;
    int data_seed = 1;
    real snr_db = 100.0;

    // Model results
    int handle = -1;
    int code;
    int saturated;
    int bands;
    int first_rows;

    // Outcome seen at the ports
    bit aborted;

    function new(bit [31:0] tag);
      this.tag = tag;
      foreach (apod[j]) apod[j] = 8'd128;
      foreach (theta[a]) theta[a] = 0.0;
      foreach (origin[a]) begin
        origin[a] = '0;
        row_a[a] = '0;
        col_a[a] = '0;
      end
    endfunction

    // Set the angles evenly over -span to +span degrees
    function void spread_angles(int count, real span);
      angles = count;
      for (int a = 0; a < count; a++) begin
        theta[a] = (count == 1) ? 0.0 : -span + 2.0 * span * a / (count - 1);
      end
    endfunction

    // Compute every angle's transmit fields from theta
    function void steer();
      int o;
      int r;
      int c;
      for (int a = 0; a < 16; a++) begin
        pwb_tb_tx_fields(theta[a], pitch16, q, x_first16, o, r, c);
        origin[a] = o;
        row_a[a] = r;
        col_a[a] = c;
      end
    endfunction

    function void hann_apod();
      for (int j = 0; j < 32; j++) begin
        apod[j] = 8'(int'(255.0 * (0.5 + 0.5 * $cos(3.14159265358979 * (j + 0.5) / 32.0)) + 0.5));
      end
    endfunction

    function longint unsigned channel_bytes();
      int count;
      count = (angles < 1) ? 1 : (angles > 16) ? 16 : angles;
      return longint'(count - 1) * angle_stride + 127 * longint'(line_stride) + 2 * samples;
    endfunction

    function longint unsigned output_bytes();
      int count;
      count = (columns < 1) ? 1 : columns;
      return longint'(count - 1) * out_stride + 2 * rows;
    endfunction

    function bit [31:0] word(int index);
      int offset;
      int angle;
      offset = 4 * index;
      if (raw_word.exists(index)) return raw_word[index];
      if (offset >= 'h80) begin
        angle = (offset - 'h80) / 16;
        case ((offset - 'h80) % 16)
          0: return origin[angle];
          4: return row_a[angle];
          8: return col_a[angle];
          default: return '0;
        endcase
      end
      if (offset >= 'h60) begin
        return {apod[offset-'h60+3], apod[offset-'h60+2], apod[offset-'h60+1], apod[offset-'h60]};
      end
      case (offset)
        'h000: return tag;
        'h004: return {12'd0, 4'(shift), 7'd0, 1'(q == 2), 3'd0, 5'(angles)};
        'h008: return ch_base[31:0];
        'h00C: return {24'd0, ch_base[39:32]};
        'h010: return {8'd0, line_stride[23:0]};
        'h014: return angle_stride;
        'h018: return 32'(samples[13:0]);
        'h01C: return 32'(t0[19:0]);
        'h020: return 32'(pitch16[6:0]);
        'h024: return 32'(x_first16[13:0]);
        'h028: return 32'(columns[8:0]);
        'h02C: return {3'd0, rows[12:0], 3'd0, first_row[12:0]};
        'h030: return {9'd0, amin[6:0], 9'd0, fnum16[6:0]};
        'h040: return out_base[31:0];
        'h044: return {24'd0, out_base[39:32]};
        'h048: return {8'd0, out_stride[23:0]};
        default: return '0;
      endcase
    endfunction

    function void write_descriptor();
      for (int i = 0; i < DESC_WORDS; i++) pwb_tb_mem_write32(desc_addr + 4 * i, word(i));
    endfunction

    function string describe();
      return $sformatf({"tag 0x%08x A %0d q %0d sh %0d Ns %0d t0 %0d p16 %0d x16 %0d Nx %0d ",
                        "n_first %0d Nz %0d F16 %0d a_min %0d ch 0x%010x ls %0d as %0d ",
                        "out 0x%010x os %0d row_a0 %0d col_a0 %0d"},
                       tag, angles, q, shift, samples, t0, pitch16, x_first16, columns, first_row,
                       rows, fnum16, amin, ch_base, line_stride, angle_stride, out_base,
                       out_stride, $signed(row_a[0]), $signed(col_a[0]));
    endfunction
  endclass

  // Random legal job, kept small so that each one runs in seconds
  class pwb_random_job;
    rand int angles;
    rand bit q2;
    rand int shift;
    rand int samples;
    rand int t0;
    rand int pitch16;
    rand int x_first16;
    rand int columns;
    rand int first_row;
    rand int rows;
    rand int fnum16;
    rand int amin;
    rand int span;
    rand int line_pad;
    rand int stride_pad;

    constraint c_small {
      angles inside {[1 : 4]};
      shift inside {[0 : 6]};
      samples inside {[64 : 1024]};
      t0 inside {[0 : 4096]};
      pitch16 inside {[16 : 64]};
      q2 -> pitch16 % 2 == 0;
      columns inside {[1 : 9]};
      x_first16 inside {[0 : 40 * 64]};
      x_first16 + (columns - 1) * pitch16 / (q2 ? 2 : 1) <= 127 * pitch16;
      first_row inside {[0 : 600]};
      rows inside {[1 : 40]};
      fnum16 inside {[8 : 64]};
      amin inside {[1 : 64]};
      span inside {[0 : 20]};
      line_pad inside {[0 : 8]};
      stride_pad inside {[0 : 8]};
    }
  endclass

endpackage
