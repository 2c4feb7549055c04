    // Sub-sample fit, median and strain tests

    // One kernel of a full-rate level as the specification computes it
    typedef struct {
      int a_lo;
      int a_hi;
      int l_lo;
      int l_hi;
      bit empty;
      bit zero;
      bit on_edge;
      bit edge_a;
      bit edge_l;
      int peak_a;
      int peak_l;
      int n0;
      int n_minus[2];
      int n_plus[2];
      bit fit[2];
      bit energy_zero_neighbour[2];
      int den[2];
      int raw[2];
      int offset[2];
      int u;
      int v;
    } fits_kernel_t;

    // Cases the fit test counts over the specification's results
    localparam int FIT_CASES = 20;
    localparam int FIT_PEAK_A_LO = 0;
    localparam int FIT_PEAK_A_HI = 1;
    localparam int FIT_PEAK_L_LO = 2;
    localparam int FIT_PEAK_L_HI = 3;
    localparam int FIT_CORNER_LO_LO = 4;
    localparam int FIT_CORNER_LO_HI = 5;
    localparam int FIT_CORNER_HI_LO = 6;
    localparam int FIT_CORNER_HI_HI = 7;
    localparam int FIT_HALF_AXIAL = 8;
    localparam int FIT_HALF_LATERAL = 9;
    localparam int FIT_CLAMP_AXIAL = 10;
    localparam int FIT_CLAMP_LATERAL = 11;
    localparam int FIT_FLAT_AXIAL = 12;
    localparam int FIT_FLAT_LATERAL = 13;
    localparam int FIT_NEIGHBOUR_NO_ENERGY = 14;
    localparam int FIT_NEIGHBOUR_NEGATIVE = 15;
    localparam int FIT_NEIGHBOUR_ZERO = 16;
    localparam int FIT_PEAK_SATURATED = 17;
    localparam int FIT_PEAK_ZERO = 18;
    localparam int FIT_ABOVE_HALF = 19;

    int fit_count[FIT_CASES];
    longint unsigned fits_table_cache[64];
    bit fits_table_ready = 1'b0;

    function string fit_case_name(input int index);
      case (index)
        FIT_PEAK_A_LO: return "peak on a_lo, lateral axis inside";
        FIT_PEAK_A_HI: return "peak on a_hi, lateral axis inside";
        FIT_PEAK_L_LO: return "peak on l_lo, axial axis inside";
        FIT_PEAK_L_HI: return "peak on l_hi, axial axis inside";
        FIT_CORNER_LO_LO: return "peak on corner (a_lo, l_lo)";
        FIT_CORNER_LO_HI: return "peak on corner (a_lo, l_hi)";
        FIT_CORNER_HI_LO: return "peak on corner (a_hi, l_lo)";
        FIT_CORNER_HI_HI: return "peak on corner (a_hi, l_hi)";
        FIT_HALF_AXIAL: return "axial offset +128 (+0.5)";
        FIT_HALF_LATERAL: return "lateral offset +128 (+0.5)";
        FIT_CLAMP_AXIAL: return "axial offset -128 clamped to -127";
        FIT_CLAMP_LATERAL: return "lateral offset -128 clamped to -127";
        FIT_FLAT_AXIAL: return "axial fit with den 0";
        FIT_FLAT_LATERAL: return "lateral fit with den 0";
        FIT_NEIGHBOUR_NO_ENERGY: return "fitted neighbour with E = 0";
        FIT_NEIGHBOUR_NEGATIVE: return "fitted neighbour NCC below 0";
        FIT_NEIGHBOUR_ZERO: return "fitted neighbour NCC 0 with E > 0";
        FIT_PEAK_SATURATED: return "fit around a saturated peak NCC";
        FIT_PEAK_ZERO: return "fit around a peak NCC of 0";
        FIT_ABOVE_HALF: return "raw offset beyond -128 or +128";
        default: return "?";
      endcase
    endfunction

    // ------------------------------------------------------------------
    // Arithmetic of the specification, written apart from the model

    function longint unsigned fits_table(input int index);
      if (!fits_table_ready) begin
        for (int i = 16; i < 64; i++) begin
          fits_table_cache[i] = longint'($floor(4194304.0 / $sqrt((real'(i) + 0.5) / 64.0) + 0.5));
        end
        fits_table_ready = 1'b1;
      end
      return fits_table_cache[index];
    endfunction

    function int fits_ncc(input longint c, input longint ek, input longint e);
      bit [127:0] p;
      bit [127:0] m;
      int length;
      int q;
      int s;
      longint unsigned y;
      longint unsigned t1;
      longint unsigned t2;
      longint unsigned t3;
      logic signed [159:0] wide_c;
      logic signed [159:0] wide_y;
      logic signed [159:0] product;
      if ((ek == 0) || (e == 0)) return 0;
      p = 128'(ek) * 128'(e);
      length = 0;
      for (int i = 127; i >= 0; i--) begin
        if (p[i]) begin
          length = i + 1;
          break;
        end
      end
      q = length + (length % 2);
      m = (q >= 24) ? (p >> (q - 24)) : (p << (24 - q));
      y = fits_table(int'(m >> 18));
      for (int step = 0; step < 2; step++) begin
        t1 = (y * y) >> 22;
        t2 = (longint'(m[63:0]) * t1) >> 24;
        t3 = 64'd12582912 - t2;
        y = (y * t3) >> 23;
      end
      s = q / 2 + 7;
      wide_c = c;
      wide_y = $signed({96'd0, y});
      product = wide_c * wide_y + (160'sd1 <<< (s - 1));
      product = product >>> s;
      if (product > 32767) return 32767;
      if (product < -32768) return -32768;
      return int'(product);
    endfunction

    // Offset before the clamp, and its den
    function int fits_raw_offset(input int n_minus, input int n0, input int n_plus, output int den);
      int num;
      int q;
      den = n_minus - 2 * n0 + n_plus;
      num = n_minus - n_plus;
      if (den >= 0) return 0;
      q = (256 * ((num < 0) ? -num : num) - den) / (-2 * den);
      return (num > 0) ? -q : q;
    endfunction

    function int fits_clamp(input int raw);
      return (raw < -127) ? -127 : ((raw > 128) ? 128 : raw);
    endfunction

    // Score compare: 1 when x wins, -1 when y wins, 0 on a tie
    function int fits_compare(input longint cx, input longint ex, input longint cy, input longint ey);
      bit [199:0] mx;
      bit [199:0] my;
      int sx;
      int sy;
      if ((ex == 0) && (ey == 0)) return 0;
      if (ex == 0) return (cy > 0) ? -1 : ((cy < 0) ? 1 : 0);
      if (ey == 0) return (cx > 0) ? 1 : ((cx < 0) ? -1 : 0);
      sx = (cx > 0) - (cx < 0);
      sy = (cy > 0) - (cy < 0);
      if (sx != sy) return (sx > sy) ? 1 : -1;
      if (sx == 0) return 0;
      mx = 200'((cx < 0) ? -cx : cx);
      mx = mx * mx * 200'(ey);
      my = 200'((cy < 0) ? -cy : cy);
      my = my * my * 200'(ex);
      if (mx == my) return 0;
      return ((mx > my) == (sx > 0)) ? 1 : -1;
    endfunction

    // Full-rate level lines of one frame, the bmode mean removed, line x at x * samples
    function void fits_level(input job_t job, input longint unsigned base, ref int level[]);
      longint unsigned word;
      int envelope[];
      int m;
      int half;
      longint sum;
      level = new[job.samples * job.lines];
      envelope = new[job.samples];
      m = 0;
      while ((1 << m) < job.mean_window) m++;
      half = job.mean_window / 2;
      for (int x = 0; x < job.lines; x++) begin
        for (int z = 0; z < job.samples; z++) begin
          word = ste_mem_read64(base + longint'(x) * longint'(job.stride) + longint'(z * SAMPLE_BYTES));
          envelope[z] = BMODE ? int'(word[7:0]) : int'($signed(word[15:0]));
        end
        for (int z = 0; z < job.samples; z++) begin
          if (!BMODE) begin
            level[x*job.samples+z] = envelope[z];
            continue;
          end
          sum = 0;
          for (int j = z - half; j < z + half; j++) begin
            sum += envelope[(j < 0) ? 0 : ((j > job.samples - 1) ? job.samples - 1 : j)];
          end
          level[x*job.samples+z] = int'((128 * (longint'(job.mean_window) * envelope[z] - sum) + half) >>> m);
        end
      end
    endfunction

    // One kernel of a single full-rate level, centre (0, 0)
    function void fits_kernel(input job_t job, ref int level_a[], ref int level_b[], input int iz, input int ix,
                              output fits_kernel_t r);
      int n;
      int cz;
      int cx;
      int za0c;
      int za1c;
      int xl0c;
      int xl1c;
      int lags_a;
      int best;
      int index;
      int minus;
      int plus;
      longint ek;
      longint c[];
      longint e[];
      r = '{default: 0};
      n = job.samples;
      cz = job.z0 + iz * job.dz;
      if (cz > n - 1) cz = n - 1;
      cx = job.x0 + ix * job.dx;
      za0c = cz - job.ka[0] / 2;
      za1c = za0c + job.ka[0] - 1;
      xl0c = cx - job.kl[0] / 2;
      xl1c = xl0c + job.kl[0] - 1;
      if (za0c < 0) za0c = 0;
      if (za1c > n - 1) za1c = n - 1;
      if (xl0c < 0) xl0c = 0;
      if (xl1c > job.lines - 1) xl1c = job.lines - 1;
      r.a_lo = (-job.sa[0] > -za0c) ? -job.sa[0] : -za0c;
      r.a_hi = (job.sa[0] < n - 1 - za1c) ? job.sa[0] : n - 1 - za1c;
      r.l_lo = (-job.sl[0] > -xl0c) ? -job.sl[0] : -xl0c;
      r.l_hi = (job.sl[0] < job.lines - 1 - xl1c) ? job.sl[0] : job.lines - 1 - xl1c;
      r.empty = (r.a_lo > r.a_hi) || (r.l_lo > r.l_hi);
      ek = 0;
      for (int j = xl0c; j <= xl1c; j++) begin
        for (int i = za0c; i <= za1c; i++) ek += longint'(level_a[j*n+i]) * longint'(level_a[j*n+i]);
      end
      r.zero = (ek == 0);
      r.on_edge = r.empty;
      if (r.empty || r.zero) return;

      // C and E of every legal lag
      lags_a = r.a_hi - r.a_lo + 1;
      c = new[lags_a * (r.l_hi - r.l_lo + 1)];
      e = new[c.size()];
      for (int l = r.l_lo; l <= r.l_hi; l++) begin
        for (int a = r.a_lo; a <= r.a_hi; a++) begin
          longint sum_c;
          longint sum_e;
          int sample;
          sum_c = 0;
          sum_e = 0;
          for (int j = xl0c; j <= xl1c; j++) begin
            for (int i = za0c; i <= za1c; i++) begin
              sample = level_b[(j+l)*n+i+a];
              sum_c += longint'(level_a[j*n+i]) * longint'(sample);
              sum_e += longint'(sample) * longint'(sample);
            end
          end
          c[(l-r.l_lo)*lags_a+a-r.a_lo] = sum_c;
          e[(l-r.l_lo)*lags_a+a-r.a_lo] = sum_e;
        end
      end

      // Exact argmax, smaller a then smaller l on ties
      best = 0;
      r.peak_a = r.a_lo;
      r.peak_l = r.l_lo;
      for (int a = r.a_lo; a <= r.a_hi; a++) begin
        for (int l = r.l_lo; l <= r.l_hi; l++) begin
          index = (l - r.l_lo) * lags_a + a - r.a_lo;
          if (fits_compare(c[index], e[index], c[best], e[best]) > 0) begin
            best = index;
            r.peak_a = a;
            r.peak_l = l;
          end
        end
      end
      r.n0 = fits_ncc(c[best], ek, e[best]);
      r.edge_a = (r.peak_a == r.a_lo) || (r.peak_a == r.a_hi);
      r.edge_l = (r.peak_l == r.l_lo) || (r.peak_l == r.l_hi);
      r.on_edge = r.edge_a || r.edge_l;

      // Fit each axis that is not an edge
      for (int axis = 0; axis < 2; axis++) begin
        if ((axis == 0) ? r.edge_a : r.edge_l) continue;
        minus = (axis == 0) ? best - 1 : best - lags_a;
        plus = (axis == 0) ? best + 1 : best + lags_a;
        r.fit[axis] = 1'b1;
        r.n_minus[axis] = fits_ncc(c[minus], ek, e[minus]);
        r.n_plus[axis] = fits_ncc(c[plus], ek, e[plus]);
        r.energy_zero_neighbour[axis] = (e[minus] == 0) || (e[plus] == 0);
        r.raw[axis] = fits_raw_offset(r.n_minus[axis], r.n0, r.n_plus[axis], r.den[axis]);
        r.offset[axis] = fits_clamp(r.raw[axis]);
      end
      r.u = 256 * r.peak_a + r.offset[0];
      r.v = 256 * r.peak_l + r.offset[1];
    endfunction

    function int fits_sat(input longint value, input int width);
      longint hi;
      hi = (longint'(1) << (width - 1)) - 1;
      return int'((value > hi) ? hi : ((value < -hi - 1) ? -hi - 1 : value));
    endfunction

    // Strain and mask of kernel iz of column ix, from the NCC and axial fields of a job's records
    function void fits_strain(input job_t job, input longint unsigned records[], input int iz, input int ix,
                              output int strain, output bit masked, output int count);
      int lo;
      int hi;
      longint t;
      longint u;
      longint st;
      longint stt;
      longint su;
      longint stu;
      longint num;
      longint den;
      longint q;
      longint unsigned record;
      lo = iz - (job.window - 1) / 2;
      hi = iz + job.window / 2;
      if (lo < 0) lo = 0;
      if (hi > job.nz - 1) hi = job.nz - 1;
      count = 0;
      st = 0;
      stt = 0;
      su = 0;
      stu = 0;
      for (int j = lo; j <= hi; j++) begin
        record = records[ix*job.nz+j];
        if (rec_ncc(record) >= job.threshold) begin
          t = j - lo;
          u = rec_disp_a(record);
          count++;
          st += t;
          stt += t * t;
          su += u;
          stu += t * u;
        end
      end
      strain = 0;
      masked = (rec_ncc(records[ix*job.nz+iz]) < job.threshold) || (count < 3);
      if (masked) return;
      num = 16 * (longint'(count) * stu - st * su);
      den = (longint'(count) * stt - st * st) * longint'(job.dz);
      q = (2 * ((num < 0) ? -num : num) + den) / (2 * den);
      strain = fits_sat((num >= 0) ? q : -q, 11);
    endfunction

    // Records of a single full-rate level job as the specification gives them
    function void fits_spec_records(input job_t job, output longint unsigned records[], output fits_kernel_t kernels[]);
      int level_a[];
      int level_b[];
      int strain;
      int count;
      bit masked;
      longint unsigned record;
      fits_level(job, job.frame_a, level_a);
      fits_level(job, job.frame_b, level_b);
      records = new[job.nz * job.nx];
      kernels = new[job.nz * job.nx];
      for (int ix = 0; ix < job.nx; ix++) begin
        for (int iz = 0; iz < job.nz; iz++) begin
          fits_kernel(job, level_a, level_b, iz, ix, kernels[ix*job.nz+iz]);
          record = 0;
          record[63:44] = 20'(fits_sat(kernels[ix*job.nz+iz].u, 20));
          record[43:30] = 14'(fits_sat(kernels[ix*job.nz+iz].v, 14));
          record[29:14] = 16'(kernels[ix*job.nz+iz].n0);
          record[2] = kernels[ix*job.nz+iz].zero;
          record[1] = kernels[ix*job.nz+iz].on_edge;
          records[ix*job.nz+iz] = record;
        end
      end
      for (int ix = 0; ix < job.nx; ix++) begin
        for (int iz = 0; iz < job.nz; iz++) begin
          fits_strain(job, records, iz, ix, strain, masked, count);
          records[ix*job.nz+iz][13:3] = 11'(strain);
          records[ix*job.nz+iz][0] = masked;
        end
      end
    endfunction

    // Compare the specification's records with the model's and the engine's
    function void fits_check_spec(input job_ctx ctx, input longint unsigned records[]);
      int model_errors;
      int engine_errors;
      longint unsigned got;
      model_errors = 0;
      engine_errors = 0;
      for (int k = 0; k < ctx.count; k++) begin
        got = ste_mem_read64(ctx.job.result + 8 * longint'(k));
        if (ctx.expected[k] != records[k]) begin
          model_errors++;
          if (model_errors <= REPORT_LIMIT) begin
            $display("  tag %0d kernel %0d (iz %0d, ix %0d): model differs from the specification", ctx.job.tag, k,
                     k % ctx.job.nz, k / ctx.job.nz);
            $display("    specification %s", rec_text(records[k]));
            $display("    model         %s", rec_text(ctx.expected[k]));
          end
        end
        if (got != records[k]) begin
          engine_errors++;
          if (engine_errors <= REPORT_LIMIT) begin
            $display("  tag %0d kernel %0d (iz %0d, ix %0d): engine differs from the specification", ctx.job.tag, k,
                     k % ctx.job.nz, k / ctx.job.nz);
            $display("    specification %s", rec_text(records[k]));
            $display("    engine        %s", rec_text(got));
          end
        end
      end
      check(model_errors == 0, $sformatf("tag %0d: %0d model records differ from the specification", ctx.job.tag,
                                         model_errors));
      check(engine_errors == 0, $sformatf("tag %0d: %0d engine records differ from the specification", ctx.job.tag,
                                          engine_errors));
    endfunction

    // ------------------------------------------------------------------
    // Frames drawn sample by sample

    function void fits_put(input job_t job, input longint unsigned base, input int line, input int z, input int value);
      longint unsigned addr;
      longint unsigned word;
      if ((line < 0) || (line >= job.lines) || (z < 0) || (z >= job.samples)) return;
      addr = base + longint'(line) * longint'(job.stride) + longint'(z * SAMPLE_BYTES);
      word = ste_mem_read64(addr);
      if (BMODE) word[7:0] = 8'(value);
      else word[15:0] = 16'(value);
      ste_mem_write64(addr, word);
    endfunction

    // Sample of frame B that lag (a, l) multiplies with the impulse of frame A at (cz + ia, cx)
    function void fits_lag(input job_t job, input int cz, input int cx, input int ia, input int a, input int l,
                           input int value);
      fits_put(job, job.frame_b, cx + l, cz + ia + a, value);
    endfunction

    // Count the cases a kernel reaches
    function void fits_note(input fits_kernel_t r);
      if (r.empty || r.zero) return;
      if ((r.peak_a == r.a_lo) && !r.edge_l) fit_count[FIT_PEAK_A_LO]++;
      if ((r.peak_a == r.a_hi) && !r.edge_l) fit_count[FIT_PEAK_A_HI]++;
      if ((r.peak_l == r.l_lo) && !r.edge_a) fit_count[FIT_PEAK_L_LO]++;
      if ((r.peak_l == r.l_hi) && !r.edge_a) fit_count[FIT_PEAK_L_HI]++;
      if ((r.peak_a == r.a_lo) && (r.peak_l == r.l_lo)) fit_count[FIT_CORNER_LO_LO]++;
      if ((r.peak_a == r.a_lo) && (r.peak_l == r.l_hi)) fit_count[FIT_CORNER_LO_HI]++;
      if ((r.peak_a == r.a_hi) && (r.peak_l == r.l_lo)) fit_count[FIT_CORNER_HI_LO]++;
      if ((r.peak_a == r.a_hi) && (r.peak_l == r.l_hi)) fit_count[FIT_CORNER_HI_HI]++;
      for (int axis = 0; axis < 2; axis++) begin
        if (!r.fit[axis]) continue;
        if (r.offset[axis] == 128) fit_count[(axis == 0) ? FIT_HALF_AXIAL : FIT_HALF_LATERAL]++;
        if (r.raw[axis] == -128) fit_count[(axis == 0) ? FIT_CLAMP_AXIAL : FIT_CLAMP_LATERAL]++;
        if (r.den[axis] == 0) fit_count[(axis == 0) ? FIT_FLAT_AXIAL : FIT_FLAT_LATERAL]++;
        if (r.energy_zero_neighbour[axis]) fit_count[FIT_NEIGHBOUR_NO_ENERGY]++;
        if ((r.n_minus[axis] < 0) || (r.n_plus[axis] < 0)) fit_count[FIT_NEIGHBOUR_NEGATIVE]++;
        if (((r.n_minus[axis] == 0) || (r.n_plus[axis] == 0)) && !r.energy_zero_neighbour[axis]) begin
          fit_count[FIT_NEIGHBOUR_ZERO]++;
        end
        if (r.n0 == 32767) fit_count[FIT_PEAK_SATURATED]++;
        if (r.n0 == 0) fit_count[FIT_PEAK_ZERO]++;
        if ((r.raw[axis] < -128) || (r.raw[axis] > 128)) fit_count[FIT_ABOVE_HALF]++;
      end
    endfunction

    // ------------------------------------------------------------------
    // Fits from impulses: one impulse in frame A under every kernel, and in frame B the values that each lag
    // meets, so every C is set directly. A sample of 1 that enters the window of one lag only makes E of that lag
    // larger without a visible change of its NCC, which turns an exact tie into a win by rounding.

    localparam int FIT_SHAPES = 20;

    function void fits_shape(input job_t job, input int shape, input int cz, input int cx);
      int v;
      int w;
      int ia;
      int peak_a;
      int peak_l;
      int sa;
      int sl;
      sa = job.sa[0];
      sl = job.sl[0];
      v = BMODE ? 200 : 20000;
      w = BMODE ? 200 : 16000;
      ia = 2;
      if (shape == 6) ia = -job.ka[0] / 2;
      fits_put(job, job.frame_a, cx, cz + ia, v);
      case (shape)
        // Exact ties with the next lag, so the peak is the smaller lag and its plus neighbour equals n0
        0: begin
          fits_lag(job, cz, cx, ia, 1, 0, w);
          fits_lag(job, cz, cx, ia, 2, 0, w);
        end
        1: begin
          fits_lag(job, cz, cx, ia, 0, 0, w);
          fits_lag(job, cz, cx, ia, 0, 1, w);
        end
        // Ties with the previous lag broken by E, so the minus neighbour equals n0
        2: begin
          fits_lag(job, cz, cx, ia, 0, 0, w);
          fits_lag(job, cz, cx, ia, 1, 0, w);
          fits_put(job, job.frame_b, cx, cz - job.ka[0] / 2, 1);
        end
        3: begin
          fits_lag(job, cz, cx, ia, 0, 0, w);
          fits_lag(job, cz, cx, ia, 0, 1, w);
          fits_put(job, job.frame_b, cx - job.kl[0] / 2, cz - 6, 1);
        end
        // Three equal lags, the first made weaker by E, so den is 0
        4: begin
          for (int a = -1; a <= 1; a++) fits_lag(job, cz, cx, ia, a, 0, w);
          fits_put(job, job.frame_b, cx, cz - job.ka[0] / 2 - 1, 1);
        end
        5: begin
          for (int l = -1; l <= 1; l++) fits_lag(job, cz, cx, ia, 0, l, w);
          fits_put(job, job.frame_b, cx - job.kl[0] / 2 - 1, cz - 6, 1);
        end
        // The impulse of frame A on the first footprint sample, so the window of lag +1 holds no energy
        6: begin
          fits_lag(job, cz, cx, ia, 0, 0, w);
          fits_lag(job, cz, cx, ia, -1, 0, w / 2);
        end
        // Negative neighbours
        7: begin
          fits_lag(job, cz, cx, ia, 0, 0, w);
          fits_lag(job, cz, cx, ia, -1, 0, BMODE ? 0 : -w / 2);
          fits_lag(job, cz, cx, ia, 0, 1, BMODE ? 0 : -w / 3);
          fits_lag(job, cz, cx, ia, 1, 0, w / 5);
        end
        // Every lag negative but one with C = 0 inside the window, so the peak NCC is 0
        8: begin
          for (int a = -sa; a <= sa; a++) begin
            for (int l = -sl; l <= sl; l++) begin
              if ((a != 2) || (l != 1)) fits_lag(job, cz, cx, ia, a, l, BMODE ? 0 : -w / 2 - 500 * (a + sa));
            end
          end
          if (BMODE) begin
            fits_lag(job, cz, cx, ia, 2, 1, w);
            fits_lag(job, cz, cx, ia, 3, 1, w / 2);
          end
        end
        // Peaks on every edge and corner, the inner neighbour strong and the other axis fitted off centre
        9, 10, 11, 12, 13, 14, 15, 16: begin
          int pa[8] = '{-1, 1, 0, 0, -1, -1, 1, 1};
          int pl[8] = '{0, 0, -1, 1, -1, 1, -1, 1};
          peak_a = pa[shape-9] * sa;
          peak_l = pl[shape-9] * sl;
          fits_lag(job, cz, cx, ia, peak_a, peak_l, w);
          if (peak_a != 0) fits_lag(job, cz, cx, ia, peak_a - pa[shape-9], peak_l, w * 9 / 10);
          else fits_lag(job, cz, cx, ia, 1, peak_l, w / 2);
          if (peak_l != 0) fits_lag(job, cz, cx, ia, peak_a, peak_l - pl[shape-9], w * 17 / 20);
          else fits_lag(job, cz, cx, ia, peak_a, 1, w / 2);
        end
        // Frame B equal to frame A under the kernel, then a small plus neighbour
        17: begin
          fits_lag(job, cz, cx, ia, 0, 0, v);
          if (!BMODE) fits_lag(job, cz, cx, ia, 1, 0, 100);
        end
        default: begin
          for (int a = -1; a <= 1; a++) begin
            for (int l = -1; l <= 1; l++) fits_lag(job, cz, cx, ia, a, l, int'($urandom_range(w / 4, w)));
          end
        end
      endcase
    endfunction

    task test_fit_offsets();
      job_t job;
      job_ctx ctx;
      job_ctx batch[$];
      longint unsigned records[];
      fits_kernel_t kernels[];
      int required[$];
      for (int i = 0; i < FIT_CASES; i++) fit_count[i] = 0;

      // Kernels 64 samples and 9 lines apart, so no search reaches another kernel's impulses
      job = default_job();
      set_level(job, 0, 32, 5, 0, 6, 2);
      set_grid(job, 40, 64, 10, 4, 9, 5);
      job.samples = job.z0 + (job.nz - 1) * job.dz + 40;
      job.lines = job.x0 + (job.nx - 1) * job.dx + 5;
      job.window = 3;
      job.threshold = 0;
      job.mean_window = 16;
      place_frames(job, 16, 0);
      void'(ste_mem_fill_pattern(PATTERN_CONSTANT, 0, BMODE, job.frame_a, job.stride, job.samples, job.lines, 0, 0,
                                 0));
      void'(ste_mem_fill_pattern(PATTERN_CONSTANT, 0, BMODE, job.frame_b, job.stride, job.samples, job.lines, 0, 0,
                                 0));
      for (int ix = 0; ix < job.nx; ix++) begin
        for (int iz = 0; iz < job.nz; iz++) begin
          fits_shape(job, (ix * job.nz + iz) % FIT_SHAPES, job.z0 + iz * job.dz, job.x0 + ix * job.dx);
        end
      end
      place_result(job);
      ctx = new_job(job);
      submit_ok(ctx);
      batch.push_back(ctx);
      wait_all(batch);
      check(ctx.done, $sformatf("tag %0d did not complete", ctx.job.tag));

      // The specification's records, and the cases they reach
      fits_spec_records(job, records, kernels);
      fits_check_spec(ctx, records);
      foreach (kernels[k]) begin
        fits_note(kernels[k]);
        if ((k % FIT_SHAPES) < 3 || (kernels[k].fit[0] && kernels[k].raw[0] == -128)) begin
          $display("  kernel %0d shape %0d: peak (%0d, %0d), NCC %0d, axial %0d %0d raw %0d, lateral %0d %0d raw %0d, record %s",
                   k, k % FIT_SHAPES, kernels[k].peak_a, kernels[k].peak_l, kernels[k].n0, kernels[k].n_minus[0],
                   kernels[k].n_plus[0], kernels[k].raw[0], kernels[k].n_minus[1], kernels[k].n_plus[1],
                   kernels[k].raw[1], rec_text(ste_mem_read64(job.result + 8 * longint'(k))));
        end
      end
      for (int i = 0; i < FIT_CASES; i++) $display("%s: %0d kernels: %s", test_name, fit_count[i], fit_case_name(i));

      // Every edge and corner on both builds, the tie constructions on the rf build, where samples are exact
      for (int i = FIT_PEAK_A_LO; i <= FIT_CORNER_HI_HI; i++) required.push_back(i);
      required.push_back(FIT_NEIGHBOUR_NEGATIVE);
      required.push_back(FIT_PEAK_SATURATED);
      required.push_back(FIT_HALF_AXIAL);
      required.push_back(FIT_HALF_LATERAL);
      if (!BMODE) begin
        required.push_back(FIT_CLAMP_AXIAL);
        required.push_back(FIT_CLAMP_LATERAL);
        required.push_back(FIT_FLAT_AXIAL);
        required.push_back(FIT_FLAT_LATERAL);
        required.push_back(FIT_NEIGHBOUR_NO_ENERGY);
        required.push_back(FIT_NEIGHBOUR_ZERO);
        required.push_back(FIT_PEAK_ZERO);
      end
      foreach (required[i]) begin
        check(fit_count[required[i]] > 0, $sformatf("case not reached: %s", fit_case_name(required[i])));
      end
    endtask

    // ------------------------------------------------------------------
    // Median and centre scaling. The finest level searches one lag only, so each record shows its centre.

    // Zero a rectangle of frame A, lines x0 to x1 and samples z0 to z1
    function void fits_zero_rectangle(input job_t job, input int x0, input int x1, input int z0, input int z1);
      for (int x = x0; x <= x1; x++) begin
        for (int z = z0; z <= z1; z++) fits_put(job, job.frame_a, x, z, 0);
      end
    endfunction

    function int fits_median(input int values[9]);
      int sorted[9];
      int t;
      sorted = values;
      for (int i = 1; i < 9; i++) begin
        for (int j = i; (j > 0) && (sorted[j-1] > sorted[j]); j--) begin
          t = sorted[j];
          sorted[j] = sorted[j-1];
          sorted[j-1] = t;
        end
      end
      return sorted[4];
    endfunction

    int median_half_negative[7];
    int median_half_positive[7];
    int median_negative_odd[7];
    int median_outlier_won;
    int median_outlier_edge;
    int median_all_equal;

    // Check every centre of the model against the median rule, and each record against its centre
    function void fits_check_centres(input job_ctx ctx);
      int info[16];
      int u[9];
      int v[9];
      int med_u;
      int med_v;
      int ca;
      int cl;
      int s;
      int z;
      int x;
      int errors;
      int engine_errors;
      int finest;
      int scale;
      longint unsigned got;
      job_t job;
      job = ctx.job;
      finest = job.levels - 1;
      errors = 0;
      engine_errors = 0;
      for (int n = 1; n < job.levels; n++) begin
        s = job.dlog[n-1] - job.dlog[n];
        for (int ix = 0; ix < job.nx; ix++) begin
          for (int iz = 0; iz < job.nz; iz++) begin
            int count;
            count = 0;
            for (int j = -1; j <= 1; j++) begin
              for (int i = -1; i <= 1; i++) begin
                z = (iz + i < 0) ? 0 : ((iz + i > job.nz - 1) ? job.nz - 1 : iz + i);
                x = (ix + j < 0) ? 0 : ((ix + j > job.nx - 1) ? job.nx - 1 : ix + j);
                ste_model_kernel_info(x * job.nz + z, n - 1, info);
                u[count] = info[INFO_U];
                v[count] = info[INFO_V];
                count++;
              end
            end
            med_u = fits_median(u);
            med_v = fits_median(v);
            ca = (med_u + (1 << (7 - s))) >>> (8 - s);
            cl = (med_v + 128) >>> 8;
            ste_model_kernel_info(ix * job.nz + iz, n, info);
            if ((info[INFO_CENTRE_A] != ca) || (info[INFO_CENTRE_L] != cl)) begin
              errors++;
              if (errors <= REPORT_LIMIT) begin
                $display("  tag %0d level %0d kernel (%0d, %0d): medians %0d %0d give centre (%0d, %0d), model (%0d, %0d)",
                         job.tag, n, iz, ix, med_u, med_v, ca, cl, info[INFO_CENTRE_A], info[INFO_CENTRE_L]);
              end
            end
            if ((med_u % (1 << (8 - s)) + (1 << (8 - s))) % (1 << (8 - s)) == (1 << (7 - s))) begin
              if (med_u < 0) median_half_negative[s+3]++;
              else median_half_positive[s+3]++;
            end
            if ((ca < 0) && (ca % 2 != 0)) median_negative_odd[s+3]++;
            if ((u[0] == u[1]) && (u[0] == u[2]) && (u[0] == u[3]) && (u[0] == u[4]) && (u[0] == u[5]) &&
                (u[0] == u[6]) && (u[0] == u[7]) && (u[0] == u[8]) && (u[0] != 0)) begin
              median_all_equal++;
            end
            if ((med_u == 0) && (u[4] != 0)) median_outlier_won++;
            if (((iz == 0) || (iz == job.nz - 1) || (ix == 0) || (ix == job.nx - 1)) && (n == 1)) begin
              for (int i = 0; i < 9; i++) begin
                if ((u[i] == 0) && (u[4] != 0)) begin
                  median_outlier_edge++;
                  break;
                end
              end
            end

            // The finest level's one lag puts the centre straight into the record
            if (n == finest) begin
              scale = 1 << job.dlog[n];
              got = ste_mem_read64(job.result + 8 * longint'(ix * job.nz + iz));
              if ((rec_disp_a(got) != fits_sat(longint'(ca) * 256 * scale, 20)) ||
                  (rec_disp_l(got) != fits_sat(longint'(cl) * 256, 14))) begin
                engine_errors++;
                if (engine_errors <= REPORT_LIMIT) begin
                  $display("  tag %0d kernel (%0d, %0d): centre (%0d, %0d) from medians %0d %0d, engine record %s",
                           job.tag, iz, ix, ca, cl, med_u, med_v, rec_text(got));
                end
              end
            end
          end
        end
      end
      check(errors == 0, $sformatf("tag %0d: %0d model centres differ from the median rule", job.tag, errors));
      check(engine_errors == 0, $sformatf("tag %0d: %0d engine records differ from their centres", job.tag,
                                          engine_errors));
    endfunction

    task test_median_centres();
      job_t job;
      job_t jobs[$];
      job_ctx batch[$];
      int pairs[$];
      int finest;
      for (int i = 0; i < 7; i++) begin
        median_half_negative[i] = 0;
        median_half_positive[i] = 0;
        median_negative_odd[i] = 0;
      end
      median_outlier_won = 0;
      median_outlier_edge = 0;
      median_all_equal = 0;

      // Coarse D then fine D, as log2 pairs: ratios 2, 4 and 8, a finer coarse level, and three levels
      pairs = '{10, 20, 30, 21, 32, 3, 12};
      foreach (pairs[p]) begin
        int coarse;
        int fine;
        int tz;
        int reach;
        coarse = pairs[p] / 10;
        fine = pairs[p] % 10;
        job = default_job();
        job.samples = 1024;
        job.lines = 24;
        job.levels = 2;
        tz = -(2 * (p % 3) + 3) * (1 << coarse) * 256 - 37 * p - 61;
        place_frames(job, 16, 0);
        speckle(job, tz, -300 - 40 * p, -30000, 20);
        set_level(job, 0, 16, 1, coarse, 12, 2);
        set_level(job, 1, 16, 1, fine, 0, 0);
        if (!BMODE && (p == pairs.size() - 1)) begin
          job.levels = 3;
          set_level(job, 0, 16, 1, 3, 8, 2);
          set_level(job, 1, 24, 3, 1, 4, 1);
          set_level(job, 2, 16, 1, 2, 0, 0);
        end
        set_grid(job, 200, 20, 32, 2, 2, 10);

        // Zero-energy outliers at the coarsest level: a corner pair, the opposite corner and the top edge's middle
        reach = (job.ka[0] / 2 + 6) << job.dlog[0];
        fits_zero_rectangle(job, 0, job.x0, 0, job.z0 + job.dz + reach);
        fits_zero_rectangle(job, job.x0 + 9 * job.dx, job.lines - 1, job.z0 + 31 * job.dz - reach, job.samples - 1);
        fits_zero_rectangle(job, job.x0 + 4 * job.dx, job.x0 + 4 * job.dx, 0, job.z0 + reach);
        place_result(job);
        jobs.push_back(job);
      end

      // Constant frames: every coarse peak on its first lag, so the coarse field is equal everywhere inside
      job = default_job();
      job.samples = 512;
      job.lines = 12;
      job.levels = 2;
      place_frames(job, 0, 0);
      void'(ste_mem_fill_pattern(PATTERN_CONSTANT, 0, BMODE, job.frame_a, job.stride, job.samples, job.lines,
                                 BMODE ? 100 : 1000, 0, 0));
      void'(ste_mem_fill_pattern(PATTERN_CONSTANT, 0, BMODE, job.frame_b, job.stride, job.samples, job.lines,
                                 BMODE ? 90 : -700, 0, 0));
      set_level(job, 0, 16, 3, 2, 5, 2);
      set_level(job, 1, 16, 1, 0, 0, 0);
      set_grid(job, 120, 16, 16, 3, 1, 6);
      place_result(job);
      if (!BMODE) jobs.push_back(job);

      // Both frames periodic over 16 samples, as many as the kernel spacing, so every inner kernel sees the same
      // data and ties at the same lag. The bmode mean window of 16 samples turns the envelope into this pattern.
      job = default_job();
      job.samples = 512;
      job.lines = 12;
      job.levels = 2;
      job.mean_window = 16;
      place_frames(job, 0, 0);
      for (int x = 0; x < job.lines; x++) begin
        for (int z = 0; z < job.samples; z++) begin
          int value;
          value = int'($floor((BMODE ? 100.0 : 12000.0) * $sin(6.283185307179586 * real'(z) / 16.0) + 0.5));
          fits_put(job, job.frame_a, x, z, BMODE ? 128 + value : value);
          value = int'($floor((BMODE ? 100.0 : 12000.0) * $sin(6.283185307179586 * real'(z + 5) / 16.0) + 0.5));
          fits_put(job, job.frame_b, x, z, BMODE ? 128 + value : value);
        end
      end
      set_level(job, 0, 16, 3, 2, 5, 2);
      set_level(job, 1, 16, 1, 0, 0, 0);
      set_grid(job, 120, 16, 16, 3, 1, 6);
      place_result(job);
      jobs.push_back(job);

      // In batches that fit the queue, each checked while the model holds its results
      foreach (jobs[i]) begin
        batch.delete();
        batch.push_back(new_job(jobs[i]));
        submit_ok(batch[0]);
        wait_all(batch);
        check(batch[0].done, $sformatf("tag %0d did not complete", batch[0].job.tag));
        void'(ste_model_run(batch[0].regs, BMODE));
        fits_check_centres(batch[0]);
      end

      for (int s = -3; s <= 3; s++) begin
        $display("%s: s %0d: %0d medians on a negative half, %0d on a positive half, %0d negative odd centres",
                 test_name, s, median_half_negative[s+3], median_half_positive[s+3], median_negative_odd[s+3]);
      end
      $display("%s: %0d kernels with nine equal coarse values, %0d edge kernels with a zero-energy outlier in their window, %0d where an outlier set the median",
               test_name, median_all_equal, median_outlier_edge, median_outlier_won);
      for (int s = 1; s <= 3; s++) begin
        check(median_negative_odd[s+3] > 0, $sformatf("case not reached: negative odd centre at s %0d", s));
      end
      check(median_half_negative[1+3] + median_half_negative[2+3] + median_half_negative[3+3] > 0,
            "case not reached: a negative median exactly half way between centres");
      check(median_all_equal > 0, "case not reached: nine equal coarse values");
      check(median_outlier_edge > 0, "case not reached: an outlier in the clamped window of an edge kernel");
    endtask

    // ------------------------------------------------------------------
    // Strain masks: zero-energy kernels leave windows with 0 to 3 entering kernels, and the threshold sits on a
    // record's NCC

    task test_strain_masks();
      job_t job;
      job_t jobs[$];
      job_ctx batch[$];
      string patterns[$];
      int windows[$];
      int thresholds[$];
      int at_threshold;
      int entering_hist[4];
      int errors;
      int strain;
      int count;
      bit masked;
      longint unsigned records[];
      longint unsigned got;

      // Column patterns: G kernels keep their data, Z kernels have frame A zeroed under them
      patterns = '{"GZZZGZZGZGGZZZGGGZZGZGGGGZGZZZZZ", "GGG", "ZGZGZGZ", "GGGGGGGGGGGGGGGGGGGGGGGGGGGGGGG",
                   "GZGZZGGZGGGZGZZGGGGZ", "GGZZGGGGZZZZZZZZGGZG", "ZZZZZZZZ", "GZZGZZGZZGGZZG"};
      windows = '{7, 3, 7, 31, 31, 4, 5, 9};
      // A threshold of 1 takes the model's NCC of one kept kernel
      thresholds = '{1, 1, 1, 1, -32768, 1, 0, 32767};
      foreach (patterns[p]) begin
        int dz;
        job = default_job();
        dz = 40;
        job.nz = patterns[p].len();
        job.samples = 80 + (job.nz - 1) * dz + 80;
        job.lines = 8;
        set_level(job, 0, 16, 3, 0, 32, 1);
        set_grid(job, 80, dz, job.nz, 2, 3, 2);
        job.window = windows[p];
        job.threshold = thresholds[p];
        job.mean_window = 16;
        place_frames(job, 0, 0);
        speckle(job, (p == 3) ? 2300 : -1100, 100, -20000 - 1000 * p, 30);
        for (int iz = 0; iz < job.nz; iz++) begin
          if (patterns[p].getc(iz) == "Z") begin
            fits_zero_rectangle(job, 0, job.lines - 1, job.z0 + iz * dz - 8 - 8, job.z0 + iz * dz + 7 + 8);
          end
        end
        place_result(job);

        // Put the threshold on a kept kernel's NCC
        if (thresholds[p] == 1) begin
          int unsigned regs[64];
          int pick_k;
          job_regs(job, regs);
          void'(ste_model_run(regs, BMODE));
          pick_k = -1;
          for (int k = job.nz - 1; k >= 0; k--) begin
            if ((patterns[p].getc(k) == "G") && ((pick_k < 0) || (k == job.nz / 2))) pick_k = k;
          end
          job.threshold = rec_ncc(ste_model_record(pick_k));
          $display("%s: pattern %0d: threshold set to the NCC %0d of kernel %0d", test_name, p, job.threshold, pick_k);
        end
        jobs.push_back(job);
      end

      foreach (jobs[i]) begin
        batch.push_back(new_job(jobs[i]));
        submit_ok(batch[i]);
      end
      wait_all(batch);

      // Strain from the engine's own NCC and displacements, against its strain field
      at_threshold = 0;
      for (int i = 0; i < 4; i++) entering_hist[i] = 0;
      foreach (batch[b]) begin
        job = batch[b].job;
        check(batch[b].done, $sformatf("tag %0d did not complete", job.tag));
        records = new[batch[b].count];
        foreach (records[k]) records[k] = ste_mem_read64(job.result + 8 * longint'(k));
        errors = 0;
        foreach (records[k]) begin
          fits_strain(job, records, k % job.nz, k / job.nz, strain, masked, count);
          got = records[k];
          at_threshold += (rec_ncc(got) == job.threshold);
          entering_hist[(count > 3) ? 3 : count]++;
          if ((rec_strain(got) != strain) || (got[0] != masked)) begin
            errors++;
            if (errors <= REPORT_LIMIT) begin
              $display("  tag %0d kernel %0d: %0d kernels enter, specification strain %0d masked %0d, engine %s",
                       job.tag, k, count, strain, masked, rec_text(got));
            end
          end
        end
        $display("%s: tag %0d, W %0d, %0d kernels a column, threshold %0d: %0d records checked against the strain rule",
                 test_name, job.tag, job.window, job.nz, job.threshold, records.size());
        check(errors == 0, $sformatf("tag %0d: %0d strains differ from the rule", job.tag, errors));
      end
      $display("%s: windows with 0, 1, 2 and 3 or more entering kernels: %0d %0d %0d %0d, %0d records at the threshold",
               test_name, entering_hist[0], entering_hist[1], entering_hist[2], entering_hist[3], at_threshold);
      for (int i = 0; i < 4; i++) check(entering_hist[i] > 0, $sformatf("case not reached: %0d entering kernels", i));
      check(at_threshold > 0, "case not reached: a record NCC equal to the threshold");
    endtask

    task run_fits_test(output bit found);
      found = 1'b1;
      case (test_name)
        "fit_offsets": test_fit_offsets();
        "median_centres": test_median_centres();
        "strain_masks": test_strain_masks();
        default: found = 1'b0;
      endcase
    endtask
