`timescale 1ns / 1ps
`include "csw_defs.vh"

module tb;

  parameter AXI_DATA_WIDTH = 256;
  parameter SHARED_BINS = 4096;
  // 0 mixed random jobs, 1 spectral sweep of every N, 2 empty jobs, 3 completion latency,
  // 4 reset in traffic
  parameter SCENARIO = 0;
  parameter JOBS = 60;

  localparam WORDS_PER_BEAT = AXI_DATA_WIDTH / 64;
  localparam BUS_BYTES = AXI_DATA_WIDTH / 8;
  localparam BIN_INDEX_WIDTH = $clog2(SHARED_BINS);
  localparam LATENCY = `CSW_READOUT_LATENCY;
  localparam CLOCK_PERIOD = 2.604;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam longint BIN_MIN = -(64'sd1 <<< 47);
  localparam longint Y_LIMIT = (64'sd1 <<< 28) - 1;
  localparam int RESPONSE_LATENCY = 120;

  // JOB RECORD
  class csw_out_job;
    int id;
    bit empty;
    bit mode;
    int width;
    int pairs;
    int value_bins;
    longint dst_base;
    longint bin_values[$];
    longint side_values[2];
    longint words[$];
    bit read_error;
    bit overflow;
    int error_burst;
    int bursts;
    int bursts_done;
    bit write_error;
    longint drained_cycle;
    longint last_response_cycle;
    longint words_written;
  endclass

  // DUT PORTS
  logic                                     clk;
  logic                                     rst_n;
  logic                                     job_push;
  logic                                     job_empty;
  logic                                     job_mode;
  logic [               `CSW_DIM_WIDTH-1:0] job_width;
  logic [             `CSW_PAIRS_WIDTH-1:0] job_pairs;
  logic [             `CSW_COUNT_WIDTH-1:0] job_value_bins;
  logic [              `CSW_ADDR_WIDTH-1:0] job_dst_base;
  wire                                      job_ready;
  logic [                              1:0] set_drained;
  logic [                              1:0] set_overflow;
  logic [                              1:0] set_read_error;
  wire                                      set_release;
  wire                                      set_release_id;
  wire                                      rd_valid;
  wire                                      rd_set;
  wire                                      rd_side;
  wire  [              BIN_INDEX_WIDTH-1:0] rd_bin;
  logic                                     rd_data_valid;
  logic [WORDS_PER_BEAT*`CSW_BIN_WIDTH-1:0] rd_data;
  wire  [            `CSW_AXI_ID_WIDTH-1:0] m_axi_awid;
  wire  [              `CSW_ADDR_WIDTH-1:0] m_axi_awaddr;
  wire  [                              7:0] m_axi_awlen;
  wire  [                              2:0] m_axi_awsize;
  wire  [                              1:0] m_axi_awburst;
  wire                                      m_axi_awlock;
  wire  [                              3:0] m_axi_awcache;
  wire  [                              2:0] m_axi_awprot;
  wire  [                              3:0] m_axi_awqos;
  wire                                      m_axi_awvalid;
  logic                                     m_axi_awready;
  wire  [               AXI_DATA_WIDTH-1:0] m_axi_wdata;
  wire  [             AXI_DATA_WIDTH/8-1:0] m_axi_wstrb;
  wire                                      m_axi_wlast;
  wire                                      m_axi_wvalid;
  logic                                     m_axi_wready;
  logic [            `CSW_AXI_ID_WIDTH-1:0] m_axi_bid;
  logic [                              1:0] m_axi_bresp;
  logic                                     m_axi_bvalid;
  wire                                      m_axi_bready;
  wire                                      retire_valid;
  wire                                      retire_read_error;
  wire                                      retire_write_error;
  wire                                      retire_overflow;

  csw_out #(
      .AXI_DATA_WIDTH(AXI_DATA_WIDTH),
      .SHARED_BINS(SHARED_BINS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_push(job_push),
      .job_empty(job_empty),
      .job_mode(job_mode),
      .job_width(job_width),
      .job_pairs(job_pairs),
      .job_value_bins(job_value_bins),
      .job_dst_base(job_dst_base),
      .job_ready(job_ready),
      .set_drained(set_drained),
      .set_overflow(set_overflow),
      .set_read_error(set_read_error),
      .set_release(set_release),
      .set_release_id(set_release_id),
      .rd_valid(rd_valid),
      .rd_set(rd_set),
      .rd_side(rd_side),
      .rd_bin(rd_bin),
      .rd_data_valid(rd_data_valid),
      .rd_data(rd_data),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .retire_valid(retire_valid),
      .retire_read_error(retire_read_error),
      .retire_write_error(retire_write_error),
      .retire_overflow(retire_overflow)
  );

  // CLOCK AND COUNTERS
  longint cycle;
  int errors;
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // REFERENCE: TWIDDLES AND COMBINE
  function automatic longint round_away(input real value);
    if (value >= 0.0) return longint'($floor(value + 0.5));
    return -longint'($floor(-value + 0.5));
  endfunction

  function automatic longint twiddle(input int half, input int phase, input bit is_sine);
    real angle;
    angle = 3.14159265358979323846 * phase / half;
    if (is_sine) return round_away($sin(angle) * 131072.0);
    return round_away($cos(angle) * 131072.0);
  endfunction

  function automatic longint signed_y(input longint bin);
    longint value;
    value = bin & ((64'sd1 <<< 29) - 1);
    if (value >= (64'sd1 <<< 28)) value = value - (64'sd1 <<< 29);
    return value;
  endfunction

  function automatic longint sign48(input longint value);
    longint low;
    low = value & ((64'sd1 <<< 48) - 1);
    if (low >= (64'sd1 <<< 47)) low = low - (64'sd1 <<< 48);
    return low;
  endfunction

  // Exact RE and IM sums of one pair, before rounding.
  function automatic void pair_sums(input csw_out_job job, input int pair, output longint real_sum,
                                    output longint imag_sum);
    int half;
    half = job.width / 2;
    real_sum = 0;
    imag_sum = 0;
    for (int phase = 0; phase < half; phase++) begin
      real_sum += signed_y(job.bin_values[pair*half+phase]) * twiddle(half, phase, 1'b0);
      imag_sum -= signed_y(job.bin_values[pair*half+phase]) * twiddle(half, phase, 1'b1);
    end
  endfunction

  // Expected output words of a job, straight from the output rules.
  function automatic void build_words(csw_out_job job);
    longint real_sum;
    longint imag_sum;
    job.words.delete();
    for (int bin = 0; bin < job.value_bins; bin++) job.words.push_back(sign48(job.bin_values[bin]));
    if (!job.mode) begin
      job.words.push_back(sign48(job.side_values[0]));
      job.words.push_back(sign48(job.side_values[1]));
      return;
    end
    for (int pair = 0; pair < job.pairs; pair++) begin
      pair_sums(job, pair, real_sum, imag_sum);
      job.words.push_back((real_sum + 4096) >>> 13);
      job.words.push_back((imag_sum + 4096) >>> 13);
    end
  endfunction

  // JOB STREAM
  csw_out_job jobs[$];
  longint next_dst;
  // After a reset in traffic the jobs before restart_first are abandoned.
  int restart_first;
  int restart_job;
  int restart_burst;
  int first_burst[$];

  function automatic longint random_bin(input bit spectral);
    int pick;
    pick = $urandom_range(0, 9);
    if (spectral) begin
      if (pick == 0) return Y_LIMIT;
      if (pick == 1) return -Y_LIMIT;
      if (pick < 4)
        return longint'($urandom_range(
            0, 32'h0fff_ffff
        )) - longint'($urandom_range(
            0, 32'h0fff_ffff
        ));
      return longint'($urandom_range(0, 65535)) - longint'($urandom_range(0, 65535));
    end
    if (pick == 0) return BIN_MIN;
    if (pick == 1) return -BIN_MIN - 1;
    if (pick < 4) return sign48({$urandom, $urandom});
    return longint'($urandom_range(0, 100000));
  endfunction

  function automatic csw_out_job new_job(input bit empty, input bit mode, input int width,
                                         input int pairs, input int value_bins,
                                         input bit errors_on);
    csw_out_job job;
    int words;
    int beats;
    longint address;
    int burst_beats;
    job = new();
    job.id = jobs.size();
    job.empty = empty;
    job.mode = mode;
    job.width = width;
    job.pairs = pairs;
    job.value_bins = mode ? pairs * (width / 2) : value_bins;
    for (int bin = 0; bin < job.value_bins; bin++)
    job.bin_values.push_back(empty ? 0 : random_bin(mode));
    job.side_values[0] = (empty || mode) ? 0 : random_bin(1'b0);
    job.side_values[1] = (empty || mode) ? 0 : random_bin(1'b0);
    job.read_error = errors_on ? ($urandom_range(0, 5) == 0) : 1'b0;
    job.overflow = errors_on ? ($urandom_range(0, 5) == 0) : 1'b0;
    build_words(job);
    words = job.words.size();
    beats = (words + WORDS_PER_BEAT - 1) / WORDS_PER_BEAT;
    job.dst_base = next_dst + BUS_BYTES * $urandom_range(0, 40);
    next_dst = job.dst_base + beats * BUS_BYTES + BUS_BYTES * $urandom_range(1, 8);
    job.bursts = 0;
    address = job.dst_base;
    while (beats > 0 && !empty) begin
      burst_beats = (256 - (address % 256)) / BUS_BYTES;
      if (burst_beats > beats) burst_beats = beats;
      beats -= burst_beats;
      address += burst_beats * BUS_BYTES;
      job.bursts++;
    end
    job.error_burst = (errors_on && !empty && $urandom_range(0, 4) == 0) ?
        $urandom_range(0, job.bursts - 1) : -1;
    job.write_error = (job.error_burst >= 0);
    job.last_response_cycle = -1;
    job.drained_cycle = -1;
    job.words_written = 0;
    jobs.push_back(job);
    return job;
  endfunction

  int boundary_pairs = 0;

  // Inverse of an odd number modulo 2^13, by Newton steps.
  function automatic longint inverse_mod_8192(input longint value);
    longint inverse;
    inverse = value;
    repeat (4) inverse = (inverse * (2 - value * inverse)) & 8191;
    return inverse;
  endfunction

  // A spectral job whose sums sit exactly on a rounding boundary, so that an
  // error of one unit in either sum changes an output word. Two phases of each
  // pair are moved so that RE and IM land on their targets modulo 2^13.
  task automatic boundary_job(input int width, input bit below);
    csw_out_job job;
    int half;
    longint real_sum;
    longint imag_sum;
    longint target;
    longint cosine[2];
    longint sine[2];
    longint determinant;
    longint inverse;
    longint real_need;
    longint imag_need;
    longint step[2];
    int chosen[2];
    bit found;
    job = new_job(1'b0, 1'b1, width, 8, 0, 1'b0);
    half = width / 2;
    target = below ? 4095 : 4096;
    // Two phases whose twiddle matrix is invertible modulo 2^13; they depend
    // on N alone.
    found = 1'b0;
    for (int first = 0; first < half && !found; first++) begin
      for (int second = first + 1; second < half && !found; second++) begin
        determinant = twiddle(half, first, 1'b0) * twiddle(half, second, 1'b1) -
            twiddle(half, second, 1'b0) * twiddle(half, first, 1'b1);
        if (determinant % 2 != 0) begin
          chosen[0] = first;
          chosen[1] = second;
          found = 1'b1;
        end
      end
    end
    if (!found) return;
    for (int index = 0; index < 2; index++) begin
      cosine[index] = twiddle(half, chosen[index], 1'b0);
      sine[index] = twiddle(half, chosen[index], 1'b1);
    end
    determinant = (cosine[0] * sine[1] - cosine[1] * sine[0]) & 8191;
    inverse = inverse_mod_8192(determinant);

    for (int pair = 0; pair < 8; pair++) begin
      // Halve the two phase bins so that the step below keeps them in range.
      for (int index = 0; index < 2; index++) begin
        job.bin_values[pair*half+chosen[index]] =
            signed_y(job.bin_values[pair*half+chosen[index]]) / 2;
      end
      pair_sums(job, pair, real_sum, imag_sum);
      // Solve C0*a + C1*b = real_need and -(S0*a + S1*b) = imag_need modulo 2^13
      real_need = (target - real_sum) & 8191;
      imag_need = (imag_sum - target) & 8191;
      step[0] = ((real_need * sine[1] - imag_need * cosine[1]) * inverse) & 8191;
      step[1] = ((imag_need * cosine[0] - real_need * sine[0]) * inverse) & 8191;
      for (int index = 0; index < 2; index++) begin
        job.bin_values[pair*half+chosen[index]] += step[index];
      end
      pair_sums(job, pair, real_sum, imag_sum);
      if (((real_sum - target) & 8191) != 0 || ((imag_sum - target) & 8191) != 0) begin
        fail($sformatf("boundary job N %0d pair %0d missed its rounding boundary", width, pair));
      end
      boundary_pairs++;
    end
    build_words(job);
  endtask

  function automatic void random_job(input bit errors_on);
    int kind;
    int width;
    kind = $urandom_range(0, 99);
    if (kind < 12) begin
      void'(new_job(1'b1, $urandom_range(0, 1), 8, 1, $urandom_range(1, 16), errors_on));
    end else if (kind < 50) begin
      width = 2 * $urandom_range(2, 32);
      void'(new_job(1'b0, 1'b1, width, $urandom_range(1, 8), 0, errors_on));
    end else if (kind < 60) begin
      void'(new_job(1'b0, 1'b0, 0, 1, SHARED_BINS - $urandom_range(0, 3), errors_on));
    end else begin
      void'(new_job(1'b0, 1'b0, 0, 1, $urandom_range(1, 300), errors_on));
    end
  endfunction

  initial begin
    next_dst = 40'h12_3456_7800 + 64'($urandom_range(0, 255)) * BUS_BYTES;
    case (SCENARIO)
      1: begin
        for (int width = 4; width <= 64; width += 2) begin
          void'(new_job(1'b0, 1'b1, width, 8, 0, 1'b0));
          void'(new_job(1'b0, 1'b1, width, $urandom_range(1, 7), 0, 1'b0));
        end
        for (int width = 4; width <= 64; width += 2) begin
          boundary_job(width, 1'b0);
          boundary_job(width, 1'b1);
        end
      end
      2: begin
        // bad jobs first, on both set parities, alone and two in a row
        void'(new_job(1'b1, 1'b0, 8, 1, 4, 1'b0));
        void'(new_job(1'b1, 1'b1, 8, 1, 4, 1'b0));
        void'(new_job(1'b0, 1'b0, 0, 1, 37, 1'b1));
        void'(new_job(1'b1, 1'b0, 8, 1, 4, 1'b0));
        void'(new_job(1'b0, 1'b1, 62, 8, 0, 1'b1));
        void'(new_job(1'b1, 1'b0, 8, 1, 4, 1'b0));
        void'(new_job(1'b1, 1'b0, 8, 1, 4, 1'b0));
        void'(new_job(1'b0, 1'b0, 0, 1, 258, 1'b1));
        void'(new_job(1'b0, 1'b1, 6, 3, 0, 1'b1));
        void'(new_job(1'b1, 1'b1, 8, 1, 4, 1'b0));
        void'(new_job(1'b0, 1'b0, 0, 1, 5, 1'b1));
        void'(new_job(1'b1, 1'b0, 8, 1, 4, 1'b0));
        void'(new_job(1'b1, 1'b0, 8, 1, 4, 1'b0));
        void'(new_job(1'b1, 1'b0, 8, 1, 4, 1'b0));
        void'(new_job(1'b0, 1'b1, 4, 1, 0, 1'b1));
        for (int index = 0; index < 20; index++) random_job(1'b1);
      end
      3: begin
        void'(new_job(1'b0, 1'b0, 0, 1, 256, 1'b0));
        void'(new_job(1'b0, 1'b1, 64, 8, 0, 1'b0));
        void'(new_job(1'b0, 1'b0, 0, 1, 256, 1'b0));
        void'(new_job(1'b0, 1'b1, 64, 8, 0, 1'b0));
      end
      4: begin
        for (int index = 0; index < 12; index++) random_job(1'b1);
        restart_first = jobs.size();
        for (int index = 0; index < 20; index++) random_job(1'b1);
      end
      default: begin
        for (int index = 0; index < JOBS; index++) random_job(1'b1);
      end
    endcase
  end

  // DISPATCH
  // Jobs take sets 0, 1, 0, 1, and job k waits for the release of job k - 2.
  int dispatched;
  bit set_free[2];
  int set_job[2];
  longint set_drain_at[2];
  bit set_loaded[2];
  int release_order;
  int retire_order;
  longint last_retire_cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_push <= 1'b0;
      dispatched = restart_job;
    end else begin
      job_push <= 1'b0;
      if (dispatched < jobs.size() && job_ready && !job_push && set_free[dispatched%2] &&
          (SCENARIO == 3 ? (retire_order == dispatched) : ($urandom_range(
              0, 3
          ) != 0))) begin
        csw_out_job job;
        int set;
        job = jobs[dispatched];
        set = dispatched % 2;
        job_push <= 1'b1;
        job_empty <= job.empty;
        job_mode <= job.mode;
        job_width <= 16'(job.width);
        job_pairs <= 4'(job.pairs);
        job_value_bins <= 13'(job.value_bins);
        job_dst_base <= job.dst_base[`CSW_ADDR_WIDTH-1:0];
        set_free[set] = 1'b0;
        set_job[set] = dispatched;
        set_loaded[set] = 1'b0;
        set_drain_at[set] = cycle +
            ((SCENARIO == 3) ?
             2 : (($urandom_range(0, 7) == 0) ? $urandom_range(100, 600) : $urandom_range(1, 60)));
        dispatched++;
      end
    end
  end

  // BINS MODEL
  longint bin_store[2][SHARED_BINS];
  longint side_bins[2][2];
  longint read_due[$];
  logic [WORDS_PER_BEAT*`CSW_BIN_WIDTH-1:0] read_data[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      set_drained <= 2'b00;
      set_overflow <= 2'b00;
      set_read_error <= 2'b00;
      rd_data_valid <= 1'b0;
      read_due.delete();
      read_data.delete();
      release_order = restart_job;
      for (int set = 0; set < 2; set++) begin
        set_free[set]   = 1'b1;
        set_loaded[set] = 1'b0;
        for (int bin = 0; bin < SHARED_BINS; bin++) bin_store[set][bin] = 0;
        side_bins[set][0] = 0;
        side_bins[set][1] = 0;
      end
    end else begin
      // drain a set some time after its job was dispatched
      for (int set = 0; set < 2; set++) begin
        if (!set_free[set] && !set_loaded[set] && cycle >= set_drain_at[set]) begin
          csw_out_job job;
          job = jobs[set_job[set]];
          for (int bin = 0; bin < job.value_bins; bin++) bin_store[set][bin] = job.bin_values[bin];
          side_bins[set][0] = job.side_values[0];
          side_bins[set][1] = job.side_values[1];
          set_loaded[set]   = 1'b1;
          job.drained_cycle = cycle + 1;
          set_drained[set] <= 1'b1;
          set_overflow[set] <= job.overflow;
          set_read_error[set] <= job.read_error;
        end
      end

      // readout with clear
      if (rd_valid) begin
        logic [WORDS_PER_BEAT*`CSW_BIN_WIDTH-1:0] beat;
        longint value;
        if (!set_drained[rd_set]) fail($sformatf("readout of set %0d before it drained", rd_set));
        if (rd_bin % WORDS_PER_BEAT != 0) fail($sformatf("unaligned readout bin %0d", rd_bin));
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          if (rd_side) begin
            value = (rd_bin + word < 2) ? side_bins[rd_set][rd_bin+word] : 0;
            if (rd_bin + word < 2) side_bins[rd_set][rd_bin+word] = 0;
          end else begin
            value = bin_store[rd_set][rd_bin+word];
            bin_store[rd_set][rd_bin+word] = 0;
          end
          beat[word*`CSW_BIN_WIDTH+:`CSW_BIN_WIDTH] = value[`CSW_BIN_WIDTH-1:0];
        end
        read_due.push_back(cycle + LATENCY - 1);
        read_data.push_back(beat);
      end
      if (read_due.size() > 0 && read_due[0] == cycle) begin
        rd_data_valid <= 1'b1;
        rd_data <= read_data[0];
        void'(read_due.pop_front());
        read_data.pop_front();
      end else begin
        rd_data_valid <= 1'b0;
        rd_data <= {WORDS_PER_BEAT{48'hdead_beef_f00d}};
      end

      // set release: every bin read and cleared, in job order
      if (set_release) begin
        if (set_release_id != release_order % 2) fail("set release out of order");
        if (!set_drained[set_release_id]) fail("release of a set that has not drained");
        for (int bin = 0; bin < SHARED_BINS; bin++) begin
          if (bin_store[set_release_id][bin] != 0) begin
            fail($sformatf("job %0d released with bin %0d unread", release_order, bin));
            break;
          end
        end
        if (side_bins[set_release_id][0] != 0 || side_bins[set_release_id][1] != 0)
          fail($sformatf("job %0d released with side bins unread", release_order));
        set_drained[set_release_id] <= 1'b0;
        set_overflow[set_release_id] <= 1'b0;
        set_read_error[set_release_id] <= 1'b0;
        set_free[set_release_id] = 1'b1;
        release_order++;
      end
    end
  end

  // WRITE SLAVE
  // Expected bursts in order, from the job list; memory holds every expected word.
  longint expected_word[longint];
  bit written_word[longint];
  int word_job[longint];
  longint burst_address[$];
  int burst_length[$];
  int burst_job[$];
  int burst_index_in_job[$];
  int aw_count;
  int w_burst;
  int w_beat;
  int b_count;
  longint response_due[$];
  int stall_left;
  int stall_mode;

  initial begin
    #1;
    foreach (jobs[index]) begin
      longint address;
      int beats;
      int length;
      int burst;
      first_burst.push_back(burst_address.size());
      if (jobs[index].empty) continue;
      for (int word = 0; word < jobs[index].words.size(); word++) begin
        expected_word[jobs[index].dst_base+8*word] = jobs[index].words[word];
        word_job[jobs[index].dst_base+8*word] = index;
      end
      address = jobs[index].dst_base;
      beats   = (jobs[index].words.size() + WORDS_PER_BEAT - 1) / WORDS_PER_BEAT;
      burst   = 0;
      while (beats > 0) begin
        length = (256 - (address % 256)) / BUS_BYTES;
        if (length > beats) length = beats;
        burst_address.push_back(address);
        burst_length.push_back(length);
        burst_job.push_back(index);
        burst_index_in_job.push_back(burst);
        burst++;
        beats -= length;
        address += length * BUS_BYTES;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awready <= 1'b0;
      m_axi_wready <= 1'b0;
      m_axi_bvalid <= 1'b0;
      m_axi_bid <= '0;
      m_axi_bresp <= 2'b00;
      aw_count = restart_burst;
      w_burst  = restart_burst;
      b_count  = restart_burst;
      w_beat   = 0;
      response_due.delete();
      stall_left = 0;
    end else begin
      // address channel
      if (m_axi_awvalid && m_axi_awready) begin
        if (aw_count >= burst_address.size()) begin
          fail("unexpected burst");
        end else begin
          if (m_axi_awaddr != burst_address[aw_count][`CSW_ADDR_WIDTH-1:0] ||
              m_axi_awlen != burst_length[aw_count] - 1)
            fail($sformatf(
                 "burst %0d: address %h len %0d, expected %h len %0d",
                 aw_count,
                 m_axi_awaddr,
                 m_axi_awlen,
                 burst_address[aw_count],
                 burst_length[aw_count] - 1
                 ));
          if ((m_axi_awaddr % 256) + (m_axi_awlen + 1) * BUS_BYTES > 256)
            fail("burst crosses a 256-byte boundary");
        end
        if (m_axi_awid != 0 || m_axi_awsize != $clog2(
                BUS_BYTES
            ) || m_axi_awburst != 2'b01 || m_axi_awlock != 1'b0 || m_axi_awcache != 4'b0011 ||
                m_axi_awprot != 3'b000 || m_axi_awqos != 4'b0000)
          fail("burst attributes");
        aw_count++;
      end

      // data channel
      if (m_axi_wvalid && (w_burst >= aw_count + (m_axi_awvalid ? 1 : 0)))
        fail("write data ahead of its burst address");
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_burst >= burst_address.size()) begin
          fail("unexpected write beat");
        end else begin
          longint beat_address;
          beat_address = burst_address[w_burst] + w_beat * BUS_BYTES;
          if (m_axi_wlast != (w_beat == burst_length[w_burst] - 1))
            fail($sformatf("wlast wrong on burst %0d beat %0d", w_burst, w_beat));
          for (int word = 0; word < WORDS_PER_BEAT; word++) begin
            longint address;
            logic [7:0] strobe;
            longint data;
            address = beat_address + 8 * word;
            strobe = m_axi_wstrb[word*8+:8];
            data = m_axi_wdata[word*64+:64];
            if (expected_word.exists(address)) begin
              if (strobe != 8'hff) fail($sformatf("strobe %h on job word at %h", strobe, address));
              if (data != expected_word[address])
                fail($sformatf(
                     "job %0d word %0d: %h, expected %h",
                     word_job[address],
                     (address - jobs[word_job[address]].dst_base) / 8,
                     data,
                     expected_word[address]
                     ));
              if (written_word.exists(address))
                fail($sformatf("word at %h written twice", address));
              written_word[address] = 1'b1;
              jobs[word_job[address]].words_written++;
            end else if (strobe != 8'h00) begin
              fail($sformatf("strobe %h past the job end at %h", strobe, address));
            end
          end
          if (w_beat == burst_length[w_burst] - 1) begin
            response_due.push_back(cycle + ((SCENARIO == 3) ? RESPONSE_LATENCY - 1 : $urandom_range(
                                   0, 40)));
            w_burst++;
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      // response channel, in order, after both address and last data
      if (m_axi_bvalid && m_axi_bready) begin
        csw_out_job job;
        job = jobs[burst_job[b_count]];
        job.bursts_done++;
        if (job.bursts_done == job.bursts) job.last_response_cycle = cycle;
        void'(response_due.pop_front());
        b_count++;
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        if (response_due.size() > 0 && b_count < aw_count && response_due[0] <= cycle) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bresp <= (jobs[burst_job[b_count]].error_burst == burst_index_in_job[b_count]) ?
              (($urandom_range(
              0, 1
          ) != 0) ? 2'b10 : 2'b11) : 2'b00;
          m_axi_bid <= '0;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end

      // backpressure: random, with long stalls of the data channel
      if (SCENARIO == 3) begin
        m_axi_awready <= 1'b1;
        m_axi_wready  <= 1'b1;
      end else begin
        if (stall_left > 0) begin
          stall_left--;
        end else if ($urandom_range(0, 399) == 0) begin
          stall_left = $urandom_range(20, 300);
          stall_mode = $urandom_range(0, 2);
        end
        m_axi_awready <= (stall_left > 0 && stall_mode == 0) ? 1'b0 : ($urandom_range(0, 2) != 0);
        m_axi_wready  <= (stall_left > 0 && stall_mode != 0) ? 1'b0 : ($urandom_range(0, 3) != 0);
      end
    end
  end

  // RETIREMENT
  longint latency_histogram;
  longint latency_spectral;

  always @(posedge clk) begin
    if (!rst_n) begin
      retire_order = restart_job;
      last_retire_cycle = cycle;
      if (m_axi_awvalid || m_axi_wvalid || m_axi_bready || rd_valid || set_release || retire_valid)
        fail($sformatf(
             "in reset: awvalid %0d wvalid %0d bready %0d rd_valid %0d release %0d retire %0d",
             m_axi_awvalid,
             m_axi_wvalid,
             m_axi_bready,
             rd_valid,
             set_release,
             retire_valid
             ));
    end
    if (rst_n && retire_valid) begin
      if (retire_order >= dispatched) begin
        fail("retirement without a job");
      end else begin
        csw_out_job job;
        job = jobs[retire_order];
        if (!job.empty) begin
          if (job.last_response_cycle < 0 || job.last_response_cycle >= cycle)
            fail($sformatf("job %0d retired before its last write response", job.id));
          if (job.words_written != job.words.size())
            fail($sformatf(
                 "job %0d retired with %0d of %0d words written",
                 job.id,
                 job.words_written,
                 job.words.size()
                 ));
          if (job.drained_cycle >= 0) begin
            if (job.mode) latency_spectral = cycle - job.drained_cycle;
            else latency_histogram = cycle - job.drained_cycle;
          end
        end else begin
          longint ready_cycle;
          ready_cycle = (last_retire_cycle > job.drained_cycle) ? last_retire_cycle :
              job.drained_cycle;
          if (cycle > ready_cycle + LATENCY + 4)
            fail($sformatf("empty job %0d retired %0d cycles late", job.id, cycle - ready_cycle));
        end
        if (retire_read_error != job.read_error || retire_overflow != job.overflow ||
            retire_write_error != job.write_error)
          fail($sformatf(
               "job %0d flags read %0d overflow %0d write %0d, expected %0d %0d %0d",
               job.id,
               retire_read_error,
               retire_overflow,
               retire_write_error,
               job.read_error,
               job.overflow,
               job.write_error
               ));
        last_retire_cycle = cycle;
        retire_order++;
      end
    end
  end

  // LATENCY TARGETS
  // From set_drained to retirement: the beats, the response latency and 10.
  int histogram_budget;
  int spectral_budget;
  initial begin
    histogram_budget = (258 + WORDS_PER_BEAT - 1) / WORDS_PER_BEAT + RESPONSE_LATENCY + 10;
    spectral_budget = (256 + WORDS_PER_BEAT - 1) / WORDS_PER_BEAT + 16 / WORDS_PER_BEAT +
        RESPONSE_LATENCY + 10;
  end

  // RUN
  initial begin
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    job_push = 1'b0;
    m_axi_bvalid = 1'b0;
    dispatched = 0;
    release_order = 0;
    retire_order = 0;
    aw_count = 0;
    w_burst = 0;
    w_beat = 0;
    b_count = 0;
    stall_left = 0;
    stall_mode = 0;
    last_retire_cycle = 0;
    latency_histogram = -1;
    latency_spectral = -1;
    set_free[0] = 1'b1;
    set_free[1] = 1'b1;
    set_loaded[0] = 1'b0;
    set_loaded[1] = 1'b0;
    for (int set = 0; set < 2; set++) begin
      for (int bin = 0; bin < SHARED_BINS; bin++) bin_store[set][bin] = 0;
      side_bins[set][0] = 0;
      side_bins[set][1] = 0;
    end
    restart_job   = 0;
    restart_burst = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (SCENARIO == 4) begin
      while (dispatched < 5 || aw_count == 0) @(posedge clk);
      repeat ($urandom_range(0, 60)) @(posedge clk);
      $display("reset at cycle %0d with %0d jobs dispatched and %0d retired", cycle, dispatched,
               retire_order);
      restart_job   = restart_first;
      restart_burst = first_burst[restart_first];
      rst_n <= 1'b0;
      repeat ($urandom_range(2, 8)) @(posedge clk);
      rst_n <= 1'b1;
    end
    while (retire_order < jobs.size() && cycle < WATCHDOG_CYCLES) @(posedge clk);
    repeat (50) @(posedge clk);
    if (cycle >= WATCHDOG_CYCLES)
      fail($sformatf("watchdog: %0d of %0d jobs retired", retire_order, jobs.size()));
    if (aw_count != burst_address.size() || w_burst != burst_address.size() ||
        b_count != burst_address.size())
      fail($sformatf(
           "bursts: %0d addresses, %0d data, %0d responses of %0d",
           aw_count,
           w_burst,
           b_count,
           burst_address.size()
           ));
    if (retire_valid) fail("extra retirement");
    if (SCENARIO == 3) begin
      $display("latency histogram 256 bins: %0d cycles (budget %0d)", latency_histogram,
               histogram_budget);
      $display("latency spectral N 64, 8 pairs: %0d cycles (budget %0d)", latency_spectral,
               spectral_budget);
      if (latency_histogram < 0 || latency_histogram > histogram_budget)
        fail("histogram completion over budget");
      if (latency_spectral < 0 || latency_spectral > spectral_budget)
        fail("spectral completion over budget");
    end
    if (SCENARIO == 1) begin
      $display("%0d pairs with both sums on a rounding boundary", boundary_pairs);
      if (boundary_pairs == 0) fail("no pair reached a rounding boundary");
    end
    $display("%0d jobs, %0d bursts, %0d cycles", jobs.size(), burst_address.size(), cycle);
    if (errors == 0) begin
      $display("CSW_TEST_RESULT PASS");
    end else begin
      $display("CSW_TEST_RESULT FAIL");
      $error("%0d errors", errors);
    end
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

endmodule
