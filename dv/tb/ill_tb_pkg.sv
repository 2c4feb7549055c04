// Top-level testbench types and model imports

package ill_tb_pkg;

  // Model memory
  import "DPI-C" function void ste_mem_clear();
  import "DPI-C" function void ste_mem_read_beat(
    input longint unsigned addr,
    output bit [127:0] data
  );
  import "DPI-C" function void ste_mem_write_beat(
    input longint unsigned addr,
    input bit [127:0] data,
    input bit [15:0] strb
  );
  import "DPI-C" function longint unsigned ste_mem_read64(input longint unsigned addr);
  import "DPI-C" function void ste_mem_write64(
    input longint unsigned addr,
    input longint unsigned v
  );

  // Frame generators
  import "DPI-C" function int ste_speckle_make(
    input int seed,
    input int bmode,
    input longint unsigned base_a,
    input longint unsigned base_b,
    input int stride,
    input int samples,
    input int lines,
    input int tz_q8,
    input int tx_q8,
    input int strain_ppm,
    input int snr_db
  );
  import "DPI-C" function int ste_mem_fill_pattern(
    input int kind,
    input int seed,
    input int bmode,
    input longint unsigned base,
    input int stride,
    input int samples,
    input int lines,
    input int value,
    input int first,
    input int count
  );
  import "DPI-C" function void ste_mem_copy_frame(
    input longint unsigned source,
    input longint unsigned destination,
    input int stride,
    input int line_bytes,
    input int lines
  );

  // Reference model
  import "DPI-C" function int ste_model_entry(
    input int unsigned regs[64],
    input int bmode,
    input int queue_count
  );
  import "DPI-C" function int ste_model_run(
    input int unsigned regs[64],
    input int bmode
  );
  import "DPI-C" function longint unsigned ste_model_record(input int k);
  import "DPI-C" function void ste_model_kernel_info(
    input int k,
    input int level,
    output int info[16]
  );
  import "DPI-C" function real ste_model_double_disp_a(input int k);
  import "DPI-C" function real ste_model_double_disp_l(input int k);
  import "DPI-C" function real ste_model_double_ncc(input int k);
  import "DPI-C" function longint ste_model_level_beats(input int level);
  import "DPI-C" function int ste_model_errors();

  // Pattern kinds
  localparam int PATTERN_CONSTANT = 0;
  localparam int PATTERN_RANDOM = 1;
  localparam int PATTERN_ZERO_SAMPLES = 2;
  localparam int PATTERN_ZERO_LINES = 3;

  // Kernel info words
  localparam int INFO_A_LO = 0;
  localparam int INFO_A_HI = 1;
  localparam int INFO_L_LO = 2;
  localparam int INFO_L_HI = 3;
  localparam int INFO_EMPTY = 4;
  localparam int INFO_PEAK_A = 5;
  localparam int INFO_PEAK_L = 6;
  localparam int INFO_CENTRE_A = 7;
  localparam int INFO_CENTRE_L = 8;
  localparam int INFO_ZERO = 9;
  localparam int INFO_EDGE = 10;
  localparam int INFO_NCC = 11;
  localparam int INFO_EXACT = 12;
  localparam int INFO_U = 13;
  localparam int INFO_V = 14;
  localparam int INFO_SEARCHED = 15;
  localparam int INFO_WORDS = 16;

  localparam int REG_WORDS = 64;
  localparam int MAX_LEVELS = 3;
  localparam int RECORD_BYTES = 8;
  localparam longint unsigned RESULT_FILL = 64'hA5C3_5A3C_A5C3_5A3C;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // One job as staged in the registers
  typedef struct {
    longint unsigned frame_a;
    longint unsigned frame_b;
    longint unsigned result;
    int stride;
    int samples;
    int lines;
    int z0;
    int x0;
    int dz;
    int dx;
    int nz;
    int nx;
    int levels;
    int format;
    int window;
    int threshold;
    int mean_window;
    int tag;
    int ka[MAX_LEVELS];
    int kl[MAX_LEVELS];
    int dlog[MAX_LEVELS];
    int sa[MAX_LEVELS];
    int sl[MAX_LEVELS];
  } job_t;

  // Write beat seen by the memory
  typedef struct {
    longint cycle;
    longint presented;
    longint unsigned addr;
    bit [127:0] data;
    bit [15:0] strb;
    bit committed;
    bit after_error;
  } write_entry_t;

  // Memory shape, error injection and log, shared by the memory model and the tests
  class ill_tb_mem_ctrl;
    // Traffic shape
    int ar_ready_percent = 100;
    int aw_ready_percent = 100;
    int w_ready_percent = 100;
    int r_valid_percent = 100;
    int b_valid_percent = 100;
    int read_latency_min = 2;
    int read_latency_max = 8;
    int b_delay_min = 0;
    int b_delay_max = 4;
    bit hold_reads = 1'b0;
    bit hold_writes = 1'b0;
    longint write_stall_until = 0;
    int write_stall_at_burst = 0;
    int write_stall_cycles = 0;

    // Serve reads and writes through one in-order queue
    bit shared_queue = 1'b0;
    int reads_behind_writes = 0;
    longint read_cycles_held = 0;
    longint write_cycles_held = 0;

    // Error injection, bursts counted from arm_errors
    int error_read_burst = 0;
    int error_write_burst = 0;
    logic [1:0] error_resp = RESP_SLVERR;
    bit error_range_read = 1'b0;
    bit error_range_write = 1'b0;
    longint unsigned error_range_lo = 0;
    longint unsigned error_range_hi = 0;
    int error_w_hold = 0;
    bit error_read_on_open_write = 1'b0;

    // First error the master took
    bit error_seen = 1'b0;
    longint error_cycle = 0;
    bit error_write = 1'b0;
    logic [1:0] error_seen_resp = 2'b00;
    longint unsigned error_addr = 0;
    int error_owed_beats = 0;
    int error_log_index = 0;
    bit error_beat_presented = 1'b0;

    // Region copied when the error is seen
    longint unsigned watch_lo = 0;
    longint unsigned watch_hi = 0;
    byte unsigned watch_copy[];

    // Counters and log
    longint cycle = 0;
    int protocol_errors = 0;
    int read_bursts = 0;
    int write_bursts = 0;
    int reads_outstanding = 0;
    int writes_outstanding = 0;
    int reads_outstanding_max = 0;
    int writes_outstanding_max = 0;
    int open_write_bursts = 0;
    int reads_during_writes = 0;
    bit write_part_sent = 1'b0;
    longint read_beats = 0;
    longint write_beats = 0;
    write_entry_t write_log[$];

    // Restart burst counting for error injection and forget the last error
    function void arm_errors();
      read_bursts = 0;
      write_bursts = 0;
      error_seen = 1'b0;
      error_owed_beats = 0;
      error_beat_presented = 1'b0;
    endfunction

    function void disarm_errors();
      error_read_burst = 0;
      error_write_burst = 0;
      error_range_read = 1'b0;
      error_range_write = 1'b0;
      error_w_hold = 0;
      error_read_on_open_write = 1'b0;
    endfunction

    // Fixed latencies, every ready and valid at once, one beat per cycle on each channel
    function void fixed_traffic(input int read_latency, input int b_delay);
      ar_ready_percent = 100;
      aw_ready_percent = 100;
      w_ready_percent = 100;
      r_valid_percent = 100;
      b_valid_percent = 100;
      read_latency_min = read_latency;
      read_latency_max = read_latency;
      b_delay_min = b_delay;
      b_delay_max = b_delay;
    endfunction

    function string range_text(input int lo, input int hi);
      return (lo == hi) ? $sformatf("%0d", lo) : $sformatf("%0d to %0d", lo, hi);
    endfunction

    function string traffic_text();
      return $sformatf(
          "read latency %s cycles from AR, write response %s cycles after the last W beat, arready %0d%%, awready %0d%%, wready %0d%%, rvalid %0d%%, bvalid %0d%% of cycles (100%% is one beat per cycle), %s",
          range_text(read_latency_min, read_latency_max), range_text(b_delay_min, b_delay_max), ar_ready_percent,
          aw_ready_percent, w_ready_percent, r_valid_percent, b_valid_percent,
          shared_queue ? "reads and writes served in one in-order queue" : "independent read and write channels");
    endfunction

    // Set every channel to a traffic shape: 0 fast, 1 moderate, 2 heavy backpressure
    function void random_traffic(input int level);
      case (level)
        0: begin
          ar_ready_percent = 100;
          aw_ready_percent = 100;
          w_ready_percent = 100;
          r_valid_percent = 100;
          b_valid_percent = 100;
          read_latency_min = 1;
          read_latency_max = 3;
          b_delay_min = 0;
          b_delay_max = 2;
        end
        1: begin
          ar_ready_percent = $urandom_range(50, 100);
          aw_ready_percent = $urandom_range(50, 100);
          w_ready_percent = $urandom_range(50, 100);
          r_valid_percent = $urandom_range(50, 100);
          b_valid_percent = $urandom_range(50, 100);
          read_latency_min = $urandom_range(1, 10);
          read_latency_max = read_latency_min + $urandom_range(0, 40);
          b_delay_min = $urandom_range(0, 5);
          b_delay_max = b_delay_min + $urandom_range(0, 20);
        end
        default: begin
          ar_ready_percent = $urandom_range(10, 60);
          aw_ready_percent = $urandom_range(10, 60);
          w_ready_percent = $urandom_range(10, 60);
          r_valid_percent = $urandom_range(10, 60);
          b_valid_percent = $urandom_range(10, 60);
          read_latency_min = $urandom_range(10, 60);
          read_latency_max = read_latency_min + $urandom_range(0, 150);
          b_delay_min = $urandom_range(0, 30);
          b_delay_max = b_delay_min + $urandom_range(0, 60);
        end
      endcase
    endfunction
  endclass

  // The one memory of the testbench
  ill_tb_mem_ctrl mem_ctrl = new();

  // Pack a job into the register image at 0x100
  function automatic void job_regs(input job_t job, output int unsigned regs[64]);
    for (int i = 0; i < REG_WORDS; i++) begin
      regs[i] = 0;
    end
    regs[0] = job.frame_a[31:0];
    regs[1] = {24'd0, job.frame_a[39:32]};
    regs[2] = job.frame_b[31:0];
    regs[3] = {24'd0, job.frame_b[39:32]};
    regs[4] = 32'(job.stride) & 32'h00FF_FFFF;
    regs[5] = ((32'(job.lines) & 32'h3FF) << 16) | (32'(job.samples) & 32'h3FFF);
    regs[6] = ((32'(job.x0) & 32'h1FF) << 16) | (32'(job.z0) & 32'h3FFF);
    regs[7] = ((32'(job.dx) & 32'h1FF) << 16) | (32'(job.dz) & 32'h3FFF);
    regs[8] = ((32'(job.nx) & 32'h1FF) << 16) | (32'(job.nz) & 32'h1FF);
    regs[9] = ((32'(job.format) & 32'h1) << 8) | (32'(job.levels) & 32'h3);
    regs[10] = ((32'(job.threshold) & 32'hFFFF) << 16) | (32'(job.window) & 32'h1F);
    regs[11] = 32'(job.mean_window) & 32'h1FF;
    regs[12] = job.result[31:0];
    regs[13] = {24'd0, job.result[39:32]};
    regs[14] = 32'(job.tag) & 32'hFFFF;
    for (int n = 0; n < MAX_LEVELS; n++) begin
      regs[16+4*n] = ((32'(job.dlog[n]) & 32'h3) << 24) | ((32'(job.kl[n]) & 32'hF) << 16) |
          (32'(job.ka[n]) & 32'h1FF);
      regs[17+4*n] = ((32'(job.sl[n]) & 32'hF) << 16) | (32'(job.sa[n]) & 32'h7F);
    end
  endfunction

  // Record fields
  function automatic int rec_disp_a(input longint unsigned r);
    return int'($signed(r[63:44]));
  endfunction

  function automatic int rec_disp_l(input longint unsigned r);
    return int'($signed(r[43:30]));
  endfunction

  function automatic int rec_ncc(input longint unsigned r);
    return int'($signed(r[29:14]));
  endfunction

  function automatic int rec_strain(input longint unsigned r);
    return int'($signed(r[13:3]));
  endfunction

  function automatic string rec_text(input longint unsigned r);
    return $sformatf("%016h (disp_a %0d, disp_l %0d, ncc %0d, strain %0d, zero %0d, edge %0d, masked %0d)",
                     r, rec_disp_a(r), rec_disp_l(r), rec_ncc(r), rec_strain(r), r[2], r[1], r[0]);
  endfunction

  function automatic string job_text(input job_t job);
    string text;
    text = $sformatf(
        "tag %0d: %0d x %0d samples, stride %0d, grid %0d x %0d from (%0d, %0d) step (%0d, %0d), %0d level(s), W %0d, thr %0d",
        job.tag, job.lines, job.samples, job.stride, job.nz, job.nx, job.z0, job.x0, job.dz,
        job.dx, job.levels, job.window, job.threshold);
    for (int n = 0; n < job.levels && n < MAX_LEVELS; n++) begin
      text = {
        text,
        $sformatf(
            "; L%0d Ka %0d Kl %0d D %0d Sa %0d Sl %0d",
            n,
            job.ka[n],
            job.kl[n],
            1 << job.dlog[n],
            job.sa[n],
            job.sl[n]
        )
      };
    end
    return text;
  endfunction

endpackage
