package csw_ccl_tb_pkg;
  import csw_ccl_model_pkg::*;
  import csw_register_pkg::*;

  localparam int ADDR_BITS = 40;
  localparam longint unsigned ADDR_MASK = (64'd1 << ADDR_BITS) - 1;
  localparam int BUS_BYTES = 32;
  localparam int BURST_BOUNDARY = 256;
  localparam int RECORD_BYTES = 64;
  localparam int LABELS = 1024;
  localparam int LANES = 16;
  localparam int MAX_WIDTH = 4096;
  localparam int MAX_HEIGHT = 4096;

  // REGISTER OFFSETS
  localparam int REG_ID = 'h000;
  localparam int REG_VERSION = 'h004;
  localparam int REG_CAPS0 = 'h008;
  localparam int REG_CAPS1 = 'h00C;
  localparam int REG_IRQ_ENABLE = 'h010;
  localparam int REG_STATUS = 'h014;
  localparam int REG_ERROR = 'h018;
  localparam int REG_DESC_CTRL = 'h100;
  localparam int REG_DESC_SRC_LO = 'h104;
  localparam int REG_DESC_SRC_HI = 'h108;
  localparam int REG_DESC_STRIDE = 'h10C;
  localparam int REG_DESC_ROI = 'h110;
  localparam int REG_DESC_DST_LO = 'h114;
  localparam int REG_DESC_DST_HI = 'h118;
  localparam int REG_DESC_WINDOW = 'h11C;
  localparam int REG_DESC_MIN_AREA = 'h120;
  localparam int REG_DESC_CAPACITY = 'h124;
  localparam int REG_DESC_PUSH = 'h180;
  localparam int REG_DONE_HEAD = 'h200;
  localparam int REG_DONE_POP = 'h204;
  localparam int REG_DONE_FOUND = 'h208;
  localparam int REG_DONE_WRITTEN = 'h20C;
  localparam int REG_DONE_FILTERED = 'h210;

  localparam int DESCRIPTOR_REGISTERS = 10;

  // STATUS AND RECORD BITS
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_BUSY = 1;
  localparam int STATUS_DESC_FULL = 2;
  localparam int STATUS_IRQ = 24;
  localparam int RECORD_VALID = 0;
  localparam int RECORD_CONFIG_ERROR = 2;
  localparam int RECORD_READ_ERROR = 3;
  localparam int RECORD_WRITE_ERROR = 4;
  localparam int RECORD_LABEL_OVERFLOW = 5;
  localparam int RECORD_CAPACITY = 6;

  // ERROR KINDS FOR COVERAGE
  localparam int KIND_CLEAN = 0;
  localparam int KIND_CONFIG = 1;
  localparam int KIND_READ = 2;
  localparam int KIND_WRITE = 3;
  localparam int KIND_OVERFLOW = 4;
  localparam int KIND_READ_OVERFLOW = 5;

  function automatic int desc_count(bit [31:0] status);
    return int'(status[11:8]);
  endfunction

  function automatic int done_count(bit [31:0] status);
    return int'(status[19:16]);
  endfunction

  // SPARSE MEMORY OF BUS BEATS
  class csw_ccl_memory;
    bit [255:0] beats[longint unsigned];

    function bit [255:0] read_beat(longint unsigned address);
      longint unsigned index = (address & ADDR_MASK) / BUS_BYTES;
      if (beats.exists(index)) return beats[index];
      return '0;
    endfunction

    function void write_beat(longint unsigned address, bit [255:0] data, bit [31:0] strobe);
      longint unsigned index = (address & ADDR_MASK) / BUS_BYTES;
      bit [255:0] old = read_beat(address);
      for (int i = 0; i < BUS_BYTES; i++) if (strobe[i]) old[8*i+:8] = data[8*i+:8];
      beats[index] = old;
    endfunction

    function void write_byte(longint unsigned address, byte unsigned value);
      longint unsigned index = (address & ADDR_MASK) / BUS_BYTES;
      bit [255:0] old = read_beat(address);
      old[8*(address%BUS_BYTES)+:8] = value;
      beats[index] = old;
    endfunction

    function byte unsigned read_byte(longint unsigned address);
      bit [255:0] beat = read_beat(address);
      return beat[8*(address%BUS_BYTES)+:8];
    endfunction

    function void fill_random(longint unsigned first, longint unsigned last);
      for (
          longint unsigned address = first - first % BUS_BYTES;
          address <= last;
          address += BUS_BYTES
      ) begin
        bit [255:0] data;
        for (int i = 0; i < 8; i++) data[32*i+:32] = $urandom();
        beats[(address&ADDR_MASK)/BUS_BYTES] = data;
      end
    endfunction

    function void clear();
      beats.delete();
    endfunction
  endclass

  // JOB: DESCRIPTOR, IMAGE, TEST KNOBS AND EXPECTATION
  class csw_ccl_job;
    bit [1:0] format;
    bit connect8;
    bit [7:0] tag;
    longint unsigned source;
    bit [23:0] stride;
    bit [15:0] width;
    bit [15:0] height;
    longint unsigned destination;
    bit [15:0] lo;
    bit [15:0] hi;
    bit [24:0] min_area;
    bit [23:0] capacity = 24'hFF_FFFF;
    int unsigned value[];  // format-masked, y * width + x

    // Test knobs
    int read_error_beat = -1;  // beat of the job answered SLVERR
    int write_error_record = -1;  // the burst holding this record is answered SLVERR
    string name = "job";

    // Scoreboard state
    int index;
    csw_ccl_model model;
    bit good;
    int read_beats;
    int served_beats;
    int received[];
    bit read_error_sent;
    longint read_failure_cycle = -1;
    bit write_error_sent;
    int aw_records;
    int w_beats;
    int aw_bursts;
    int bursts_answered;
    int bursts[$];  // records of each write burst, in address order

    function int pixel_bytes();
      return (format == 0) ? 1 : 2;
    endfunction

    function int pixel_bits();
      case (format)
        2'd0: return 8;
        2'd1: return 10;
        2'd2: return 12;
        default: return 16;
      endcase
    endfunction

    function int unsigned value_mask();
      return (1 << pixel_bits()) - 1;
    endfunction

    function bit descriptor_ok();
      if (width == 0 || width > MAX_WIDTH || height == 0 || height > MAX_HEIGHT) return 0;
      if (source % pixel_bytes() != 0 || stride % pixel_bytes() != 0) return 0;
      if (destination % RECORD_BYTES != 0) return 0;
      return 1;
    endfunction

    function bit [31:0] register_value(int address);
      case (address)
        REG_DESC_CTRL: return {8'd0, tag, 12'd0, format, 1'b0, connect8};
        REG_DESC_SRC_LO: return source[31:0];
        REG_DESC_SRC_HI: return {24'd0, source[39:32]};
        REG_DESC_STRIDE: return {8'd0, stride};
        REG_DESC_ROI: return {height, width};
        REG_DESC_DST_LO: return destination[31:0];
        REG_DESC_DST_HI: return {24'd0, destination[39:32]};
        REG_DESC_WINDOW: return {hi, lo};
        REG_DESC_MIN_AREA: return {7'd0, min_area};
        REG_DESC_CAPACITY: return {8'd0, capacity};
        default: return 0;
      endcase
    endfunction

    function string describe();
      return $sformatf(
          "%s tag %0d %0dx%0d format %0d %0s-conn src %h stride %0d dst %h window %0d..%0d min %0d cap %0d",
          name,
          tag,
          width,
          height,
          format,
          connect8 ? "8" : "4",
          source,
          stride,
          destination,
          lo,
          hi,
          min_area,
          capacity
      );
    endfunction

    // Address of the row's first byte, modulo 2^40
    function longint unsigned row_address(int row);
      return (source + longint'(row) * stride) & ADDR_MASK;
    endfunction

    function int row_beats(int row);
      longint unsigned first = row_address(row);
      longint unsigned last = first + longint'(width) * pixel_bytes() - 1;
      return int'(last / BUS_BYTES - first / BUS_BYTES + 1);
    endfunction

    function int record_count();
      return (good && model != null) ? int'(model.written_count) : 0;
    endfunction

    function bit [31:0] expected_head();
      bit [31:0] head = 0;
      head[RECORD_VALID] = 1;
      head[15:8] = tag;
      if (!good) begin
        head[RECORD_CONFIG_ERROR] = 1;
        return head;
      end
      head[RECORD_READ_ERROR] = read_error_sent;
      head[RECORD_WRITE_ERROR] = write_error_sent;
      head[RECORD_LABEL_OVERFLOW] = model.label_overflow;
      head[RECORD_CAPACITY] = model.capacity_flag;
      return head;
    endfunction

    function int error_kind();
      if (!good) return KIND_CONFIG;
      if (read_error_sent && model.label_overflow) return KIND_READ_OVERFLOW;
      if (read_error_sent) return KIND_READ;
      if (model.label_overflow) return KIND_OVERFLOW;
      if (write_error_sent) return KIND_WRITE;
      return KIND_CLEAN;
    endfunction
  endclass

  typedef struct {
    longint unsigned address;
    int beats;
    int job;
  } csw_ccl_read_t;

  typedef struct {
    longint unsigned address;
    int job;
    int first_record;
    int records;
    bit error;
  } csw_ccl_write_t;

  // Bytes no burst may touch, with the reason
  typedef struct {
    longint unsigned first;
    longint unsigned last;
    string reason;
  } csw_ccl_region_t;

  // EVENTS FOR COVERAGE
  localparam int EVENT_QUEUE_OVERFLOW = 0;
  localparam int EVENT_UNMAPPED_READ = 1;
  localparam int EVENT_UNMAPPED_WRITE = 2;
  localparam int EVENT_RESET_READS = 3;
  localparam int EVENT_RESET_WRITES = 4;
  localparam int EVENT_RESET_QUIET = 5;

  // COVERAGE SEEN AT THE PORTS AND IN THE MODEL
  class csw_ccl_coverage;
    covergroup job_cg with function sample (
        bit [1:0] format,
        bit connect8,
        int kind,
        bit capacity,
        bit filtered,
        int found,
        int capacity_outcome,
        int filter_outcome,
        int overflow_row
    );
      format_cp: coverpoint format;
      connect_cp: coverpoint connect8;
      kind_cp: coverpoint kind {
        bins clean = {KIND_CLEAN};
        bins config_error = {KIND_CONFIG};
        bins read_error = {KIND_READ};
        bins write_error = {KIND_WRITE};
        bins overflow = {KIND_OVERFLOW};
        bins read_and_overflow = {KIND_READ_OVERFLOW};
      }
      capacity_cp: coverpoint capacity;
      filter_cp: coverpoint filtered;
      found_cp: coverpoint found {
        bins none = {0};
        bins one = {1};
        bins few = {[2 : 63]};
        bins many = {[64 : 1023]};
        bins pool = {[1024 : $]};
      }
      // 0 capacity 0, 1 room left, 2 exactly met, 3 records dropped
      capacity_outcome_cp: coverpoint capacity_outcome {
        bins zero = {0}; bins room = {1}; bins met = {2}; bins exceeded = {3};
      }
      // 0 nothing found, 1 none filtered, 2 some, 3 all
      filter_outcome_cp: coverpoint filter_outcome {
        bins nothing = {0}; bins none = {1}; bins some = {2}; bins all = {3};
      }
      overflow_cp: coverpoint overflow_row {
        bins none = {-1}; bins first_row = {0}; bins second_row = {1}; bins later = {[2 : $]};
      }
      format_connect_cross: cross format_cp, connect_cp;
      kind_connect_cross: cross kind_cp, connect_cp;
      capacity_filter_cross: cross capacity_outcome_cp, filter_outcome_cp;
    endgroup

    covergroup event_cg with function sample (int kind, bit [4:0] error_bits);
      kind_cp: coverpoint kind {
        bins queue_overflow = {EVENT_QUEUE_OVERFLOW};
        bins unmapped_read = {EVENT_UNMAPPED_READ};
        bins unmapped_write = {EVENT_UNMAPPED_WRITE};
        bins reset_reads = {EVENT_RESET_READS};
        bins reset_writes = {EVENT_RESET_WRITES};
        bins reset_quiet = {EVENT_RESET_QUIET};
      }
      error_cp: coverpoint error_bits {
        bins none = {5'b00000};
        bins queue_overflow = {5'b00001};
        bins config_error = {5'b00010};
        bins read_error = {5'b00100};
        bins write_error = {5'b01000};
        bins label_overflow = {5'b10000};
        bins several = default;
      }
    endgroup

    // ERROR as read after each retirement
    covergroup error_cg with function sample (bit [4:0] error_bits);
      queue_overflow_cp: coverpoint error_bits[0];
      config_cp: coverpoint error_bits[1];
      read_cp: coverpoint error_bits[2];
      write_cp: coverpoint error_bits[3];
      label_overflow_cp: coverpoint error_bits[4];
    endgroup

    covergroup row_cg with function sample (int unions, int completions, int runs);
      unions_cp: coverpoint unions {
        bins none = {0};
        bins one = {1};
        bins few = {[2 : 7]};
        bins many = {[8 : 255]};
        bins most = {[256 : $]};
      }
      completions_cp: coverpoint completions {
        bins none = {0};
        bins one = {1};
        bins few = {[2 : 7]};
        bins many = {[8 : 255]};
        bins most = {[256 : $]};
      }
      runs_cp: coverpoint runs {
        bins none = {0};
        bins one = {1};
        bins few = {[2 : 15]};
        bins many = {[16 : 511]};
        bins most = {[512 : $]};
      }
      unions_completions_cross: cross unions_cp, completions_cp;
    endgroup

    covergroup burst_cg with function sample (int records, int offset);
      records_cp: coverpoint records {bins records[] = {[1 : 4]};}
      offset_cp: coverpoint offset {bins offsets[] = {0, 64, 128, 192};}
      records_offset_cross: cross records_cp, offset_cp;
    endgroup

    function new();
      job_cg   = new();
      row_cg   = new();
      burst_cg = new();
      event_cg = new();
      error_cg = new();
    endfunction
  endclass

  // SCOREBOARD
  class csw_ccl_scoreboard;
    csw_ccl_job jobs[$];
    csw_ccl_read_t expected_reads[$];
    int retired = 0;
    int aw_job = 0;
    int error_base = 0;
    int epoch_base = 0;  // first job since the last reset
    bit queue_overflow_expected = 0;
    csw_ccl_region_t forbidden[$];
    csw_ccl_coverage coverage = new();
    bit sample_rows = 1;
    longint records_found = 0;
    longint records_written = 0;
    int kinds[int];

    // Reads and records of a good job; the model runs on the image as pushed
    function void add_job(csw_ccl_job job);
      job.index = jobs.size();
      job.good = job.descriptor_ok();
      job.read_error_sent = 0;
      job.write_error_sent = 0;
      job.aw_records = 0;
      job.w_beats = 0;
      job.aw_bursts = 0;
      job.bursts_answered = 0;
      job.bursts.delete();
      job.read_beats = 0;
      job.served_beats = 0;
      jobs.push_back(job);
      if (!job.good) begin
        forbid_bad_job(job);
        return;
      end
      for (int row = 0; row < job.height; row++) begin
        longint unsigned address = job.row_address(row);
        int beats = job.row_beats(row);
        address -= address % BUS_BYTES;
        job.read_beats += beats;
        while (beats > 0) begin
          csw_ccl_read_t burst;
          int room = int'((BURST_BOUNDARY - address % BURST_BOUNDARY) / BUS_BYTES);
          burst.address = address & ADDR_MASK;
          burst.beats = (beats < room) ? beats : room;
          burst.job = job.index;
          expected_reads.push_back(burst);
          address += burst.beats * BUS_BYTES;
          beats -= burst.beats;
        end
      end
      if (job.read_error_beat >= job.read_beats) job.read_error_beat = -1;
      run_model(job);
    endfunction

    // A bad descriptor's first beat and first record are out of bounds for good
    function void forbid_bad_job(csw_ccl_job job);
      csw_ccl_region_t region;
      region.first  = job.source & ADDR_MASK & ~longint'(BUS_BYTES - 1);
      region.last   = region.first + BUS_BYTES - 1;
      region.reason = {"the first beat of the bad ", job.describe()};
      forbidden.push_back(region);
      region.first  = job.destination & ADDR_MASK & ~longint'(RECORD_BYTES - 1);
      region.last   = region.first + RECORD_BYTES - 1;
      region.reason = {"the first record of the bad ", job.describe()};
      forbidden.push_back(region);
    endfunction

    // Every byte a job lost to reset could have read or written
    function void forbid_lost_job(csw_ccl_job job);
      csw_ccl_region_t region;
      longint unsigned first = job.row_address(0);
      longint unsigned last = first;
      if (!job.good) return;
      for (int row = 0; row < job.height; row++) begin
        longint unsigned row_first = job.row_address(row);
        longint unsigned row_last = row_first + longint'(job.width) * job.pixel_bytes() - 1;
        if (row_first < first) first = row_first;
        if (row_last > last) last = row_last;
      end
      region.first  = first & ~longint'(BUS_BYTES - 1);
      region.last   = last | (BUS_BYTES - 1);
      region.reason = {"the ROI of the lost ", job.describe()};
      forbidden.push_back(region);
      if (job.record_count() > 0) begin
        region.first  = job.destination;
        region.last   = job.destination + longint'(job.record_count()) * RECORD_BYTES - 1;
        region.reason = {"the records of the lost ", job.describe()};
        forbidden.push_back(region);
      end
    endfunction

    function void check_forbidden(string channel, longint unsigned address, int beats);
      longint unsigned last = address + longint'(beats) * BUS_BYTES - 1;
      foreach (forbidden[i]) begin
        if (address <= forbidden[i].last && last >= forbidden[i].first) begin
          csw_log::error(
              $sformatf(
              "%s burst %h len %0d touches %s", channel, address, beats, forbidden[i].reason));
        end
      end
    endfunction

    // The burst lies between the beats holding the first and last byte of one row
    function bit inside_rows(csw_ccl_job job, longint unsigned address, int beats);
      longint unsigned last = address + longint'(beats) * BUS_BYTES - 1;
      for (int row = 0; row < job.height; row++) begin
        longint unsigned row_first = job.row_address(row) & ~longint'(BUS_BYTES - 1);
        longint unsigned row_last = (job.row_address(
            row
        ) + longint'(job.width) * job.pixel_bytes() - 1) | (BUS_BYTES - 1);
        if (address >= row_first && last <= row_last) return 1;
      end
      return 0;
    endfunction

    // ERROR after the first count jobs since the last clear have retired
    function bit [4:0] error_bits_through(int count);
      bit [31:0] all = 0;
      bit [ 4:0] bits;
      for (int i = error_base; i < count && i < jobs.size(); i++) all |= jobs[i].expected_head();
      bits = all[RECORD_LABEL_OVERFLOW:RECORD_CONFIG_ERROR] << 1;
      bits[0] = queue_overflow_expected;
      return bits;
    endfunction

    function void run_model(csw_ccl_job job);
      job.model = new();
      job.model.width = job.width;
      job.model.height = job.height;
      job.model.connect8 = job.connect8;
      job.model.labels = LABELS;
      job.model.min_area = job.min_area;
      job.model.capacity = job.capacity;
      job.model.lo = job.lo;
      job.model.hi = job.hi;
      job.model.value = job.value;
      job.model.read_error = (job.read_error_beat >= 0);
      job.received = new[job.height];
      if (job.read_error_beat >= 0) begin
        int beat = 0;
        for (int row = 0; row < job.height; row++) begin
          int beats = job.row_beats(row);
          int offset = int'(job.row_address(row) % BUS_BYTES);
          if (job.read_error_beat >= beat + beats) job.received[row] = job.width;
          else if (job.read_error_beat <= beat) job.received[row] = 0;
          else
            job.received[row] = ((job.read_error_beat - beat) * BUS_BYTES - offset) /
              job.pixel_bytes();
          if (job.received[row] > job.width) job.received[row] = job.width;
          beat += beats;
        end
      end
      job.model.received = job.received;
      job.model.run();
    endfunction

    // The newest job was dropped by a full queue before any of its traffic
    function void remove_last_job();
      csw_ccl_job job = jobs.pop_back();
      while (expected_reads.size() > 0 && expected_reads[$].job == job.index) begin
        void'(expected_reads.pop_back());
      end
    endfunction

    function void forget_all();
      expected_reads.delete();
      retired = jobs.size();
      aw_job = jobs.size();
      error_base = jobs.size();
      epoch_base = jobs.size();
      queue_overflow_expected = 0;
    endfunction

    // READ BURSTS
    function int match_read(longint unsigned address, int beats, longint issue_cycle);
      while (expected_reads.size() > 0) begin
        csw_ccl_read_t head = expected_reads[0];
        csw_ccl_job job = jobs[head.job];
        if (head.address == address && head.beats == beats) begin
          void'(expected_reads.pop_front());
          if (job.read_failure_cycle >= 0 && issue_cycle > job.read_failure_cycle) begin
            csw_log::error($sformatf(
                               "read %h of %s issued %0d cycles after its read error",
                               address,
                               job.describe(),
                               issue_cycle - job.read_failure_cycle
                               ));
          end
          return head.job;
        end
        if (job.read_failure_cycle >= 0) begin
          void'(expected_reads.pop_front());
          continue;
        end
        csw_log::error($sformatf(
                           "read burst %h len %0d, expected %h len %0d of %s",
                           address,
                           beats,
                           head.address,
                           head.beats,
                           job.describe()
                           ));
        if (!inside_rows(job, address, beats)) begin
          csw_log::error(
              $sformatf(
              "read burst %h len %0d outside the rows of %s", address, beats, job.describe()));
        end
        void'(expected_reads.pop_front());
        return head.job;
      end
      csw_log::error($sformatf("unexpected read burst %h len %0d", address, beats));
      return -1;
    endfunction

    // WRITE BURSTS
    function int next_write_job();
      while (aw_job < jobs.size() && jobs[aw_job].aw_records >= jobs[aw_job].record_count()) begin
        aw_job++;
      end
      return (aw_job < jobs.size()) ? aw_job : -1;
    endfunction

    function void match_write(longint unsigned address, int beats, output csw_ccl_write_t burst);
      int index = next_write_job();
      csw_ccl_job job;
      longint unsigned expected;
      burst.address = address;
      burst.job = index;
      burst.first_record = 0;
      burst.records = beats / 2;
      burst.error = 0;
      if (index < 0) begin
        csw_log::error($sformatf("unexpected write burst %h len %0d", address, beats));
        return;
      end
      job = jobs[index];
      expected = (job.destination + longint'(job.aw_records) * RECORD_BYTES) & ADDR_MASK;
      if (beats % 2 != 0 || beats > 8) begin
        csw_log::error($sformatf(
                           "write burst %h of %0d beats, not whole records", address, beats));
      end
      if (address != expected) begin
        csw_log::error($sformatf(
                           "write burst %h, expected record %0d at %h of %s",
                           address,
                           job.aw_records,
                           expected,
                           job.describe()
                           ));
      end
      if (address < job.destination || longint'(address) + longint'(beats) * BUS_BYTES >
          job.destination + longint'(job.record_count()) * RECORD_BYTES) begin
        csw_log::error($sformatf(
                           "write burst %h len %0d outside the %0d records of %s",
                           address,
                           beats,
                           job.record_count(),
                           job.describe()
                           ));
      end
      if (job.aw_records + burst.records > job.record_count()) begin
        csw_log::error($sformatf(
                           "write burst %h of %0d records past the %0d records of %s",
                           address,
                           burst.records,
                           job.record_count(),
                           job.describe()
                           ));
      end
      burst.first_record = job.aw_records;
      burst.error = job.write_error_record >= burst.first_record &&
          job.write_error_record < burst.first_record + burst.records;
      if (burst.error) job.write_error_sent = 1;
      coverage.burst_cg.sample(burst.records, int'(address % BURST_BOUNDARY));
      job.aw_records += burst.records;
      job.aw_bursts++;
      job.bursts.push_back(burst.records);
    endfunction

    function void check_beat(csw_ccl_write_t burst, int beat, bit [255:0] data, bit [31:0] strobe,
                             bit last);
      csw_ccl_job job;
      int record = burst.first_record + beat / 2;
      logic [63:0] words[8];
      bit [255:0] expected;
      if (burst.job < 0) return;
      job = jobs[burst.job];
      job.w_beats++;
      if (strobe != '1)
        csw_log::error($sformatf(
                           "write strobe %h in record %0d of %s", strobe, record, job.describe()));
      if (last != (beat == 2 * burst.records - 1)) begin
        csw_log::error(
            $sformatf("wlast %0d on beat %0d of a %0d-beat burst", last, beat, 2 * burst.records));
      end
      if (record >= job.record_count()) return;
      csw_ccl_model::pack_record(job.model.written[record], words);
      for (int i = 0; i < 4; i++) expected[64*i+:64] = words[4*(beat%2)+i];
      if (data != expected) begin
        csw_log::error($sformatf(
                           "record %0d half %0d of %s is %h, expected %h (%s)",
                           record,
                           beat % 2,
                           job.describe(),
                           data,
                           expected,
                           csw_ccl_model::blob_to_string(
                               job.model.written[record]
                           )
                           ));
      end
    endfunction

    function void write_answered(csw_ccl_write_t burst);
      if (burst.job >= 0) jobs[burst.job].bursts_answered++;
    endfunction

    // COMPLETION RECORD
    function void check_record(bit [31:0] head, bit [31:0] found, bit [31:0] written,
                               bit [31:0] filtered);
      csw_ccl_job job;
      bit [31:0] expected;
      if (retired >= jobs.size()) begin
        csw_log::error($sformatf("record %h with no job outstanding", head));
        return;
      end
      job = jobs[retired];
      retired++;
      expected = job.expected_head();
      if (head != expected) begin
        csw_log::error($sformatf(
                           "DONE_HEAD %h, expected %h for %s", head, expected, job.describe()));
      end
      if (job.good) begin
        if (found != job.model.found_count || written != job.model.written_count ||
            filtered != job.model.filtered_count) begin
          csw_log::error($sformatf(
                             "counts found %0d written %0d filtered %0d, expected %0d %0d %0d for %s",
                             found,
                             written,
                             filtered,
                             job.model.found_count,
                             job.model.written_count,
                             job.model.filtered_count,
                             job.describe()
                             ));
        end
        if (job.aw_records != job.record_count() || job.w_beats != 2 * job.record_count()) begin
          csw_log::error($sformatf(
                             "%s retired with %0d of %0d records addressed, %0d beats",
                             job.describe(),
                             job.aw_records,
                             job.record_count(),
                             job.w_beats
                             ));
        end
        if (job.bursts_answered != job.aw_bursts) begin
          csw_log::error($sformatf(
                             "%s retired before its last write response (%0d of %0d)",
                             job.describe(),
                             job.bursts_answered,
                             job.aw_bursts
                             ));
        end
        if ((job.read_error_beat >= 0) != job.read_error_sent) begin
          csw_log::error(
              $sformatf(
              "%s retired before its error beat %0d was served", job.describe(), job.read_error_beat
              ));
        end
      end else if (found != 0 || written != 0 || filtered != 0) begin
        csw_log::error(
            $sformatf(
            "counts %0d %0d %0d for the empty %s", found, written, filtered, job.describe()));
      end
      if (job.good) begin
        records_found += job.model.found_count;
        records_written += job.model.written_count;
      end
      kinds[job.error_kind()]++;
      sample_job(job);
    endfunction

    function string kinds_summary();
      string names[6] = '{"clean", "config", "read", "write", "overflow", "read and overflow"};
      string text = "";
      foreach (names[i])
      if (kinds.exists(i)) text = {text, $sformatf(" %s %0d", names[i], kinds[i])};
      return text;
    endfunction

    function void sample_job(csw_ccl_job job);
      int kept;
      int capacity_outcome;
      int filter_outcome;
      if (!job.good) begin
        coverage.job_cg.sample(job.format, job.connect8, KIND_CONFIG, 0, 0, 0, 1, 0, -1);
        return;
      end
      kept = int'(job.model.found_count - job.model.filtered_count);
      if (job.capacity == 0) capacity_outcome = 0;
      else if (kept < job.capacity) capacity_outcome = 1;
      else if (kept == job.capacity) capacity_outcome = 2;
      else capacity_outcome = 3;
      if (job.model.found_count == 0) filter_outcome = 0;
      else if (job.model.filtered_count == 0) filter_outcome = 1;
      else if (kept > 0) filter_outcome = 2;
      else filter_outcome = 3;
      coverage.job_cg.sample(job.format, job.connect8, job.error_kind(), job.model.capacity_flag,
                             job.model.filtered_count > 0, int'(job.model.found_count),
                             capacity_outcome, filter_outcome, job.model.overflow_row);
      if (!sample_rows) return;
      for (int row = 0; row <= job.height; row++) begin
        int unions = (row < job.model.unions.size()) ? int'(job.model.unions[row]) : 0;
        int runs = (row < job.model.runs.size()) ? int'(job.model.runs[row]) : 0;
        int completions = (row < job.model.completions.size()) ?
            int'(job.model.completions[row]) : 0;
        coverage.row_cg.sample(unions, completions, runs);
      end
    endfunction

    function void check_all_traffic_seen();
      foreach (expected_reads[i]) begin
        if (jobs[expected_reads[i].job].read_failure_cycle < 0) begin
          csw_log::error($sformatf(
                             "read burst %h of %s never issued",
                             expected_reads[i].address,
                             jobs[expected_reads[i].job].describe()
                             ));
          break;
        end
      end
      if (next_write_job() >= 0) begin
        csw_log::error($sformatf("records of %s never written", jobs[aw_job].describe()));
      end
    endfunction
  endclass

  // AXI4 MEMORY SLAVE
  typedef struct {
    longint unsigned address;
    int beats;
    int job;
    longint ready_cycle;
  } csw_ccl_pending_read_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0] strobe;
    bit last;
  } csw_ccl_beat_t;

  typedef struct {
    csw_ccl_write_t burst;
    longint ready_cycle;
  } csw_ccl_response_t;

  class csw_ccl_axi_memory;
    virtual csw_axi_if vif;
    csw_ccl_memory memory;
    csw_ccl_scoreboard scoreboard;

    // Knobs
    int read_latency_min = 120;
    int read_latency_max = 120;
    int read_gap_percent = 0;
    int ar_ready_percent = 100;
    int aw_ready_percent = 100;
    int w_ready_percent = 100;
    int b_gap_percent = 0;
    int write_latency_min = 120;
    int write_latency_max = 120;
    int aw_ready_every = 0;  // awready high one cycle in this many, 0 to use aw_ready_percent
    int w_ready_every = 0;  // wready high one cycle in this many, 0 to use w_ready_percent

    // State
    longint cycle = 0;
    csw_ccl_pending_read_t pending_reads[$];
    bit r_active = 0;
    csw_ccl_pending_read_t r_burst;
    int r_beat = 0;
    bit r_valid = 0;
    bit r_error = 0;
    bit ar_waiting = 0;
    longint ar_issue_cycle = 0;
    longint last_failure_cycle = -1;
    int last_failed_job = -1;
    csw_ccl_write_t pending_writes[$];
    csw_ccl_beat_t write_beats[$];
    int w_beat = 0;
    csw_ccl_response_t responses[$];
    bit b_valid = 0;
    int aw_handshakes = 0;
    int w_side_beat = 0;
    int w_side_bursts = 0;
    bit was_in_reset = 0;

    // Requests left waiting in the cycle before
    bit ar_held = 0;
    bit aw_held = 0;
    bit w_held = 0;
    bit [47:0] ar_request;
    bit [47:0] aw_request;
    bit [288:0] w_request;

    // Measurement
    longint first_ar_cycle = -1;
    longint last_beat_cycle = -1;
    longint beats_accepted = 0;
    longint irq_rise_cycle = -1;
    longint reset_release_cycle = 0;
    longint first_ar_after_reset = -1;
    bit irq_last = 0;
    int irq_rises = 0;
    int irq_falls = 0;
    longint irq_fall_cycles[$];
    longint read_bursts = 0;
    longint write_bursts = 0;
    longint rready_stalls = 0;

    function new(virtual csw_axi_if vif, csw_ccl_memory memory, csw_ccl_scoreboard scoreboard);
      this.vif = vif;
      this.memory = memory;
      this.scoreboard = scoreboard;
    endfunction

    function void set_random(bit enable);
      if (enable) begin
        read_latency_min = 4;
        read_latency_max = 150;
        read_gap_percent = 25;
        ar_ready_percent = 60;
        aw_ready_percent = 50;
        w_ready_percent = 60;
        b_gap_percent = 30;
        write_latency_min = 1;
        write_latency_max = 60;
      end else begin
        read_latency_min = 120;
        read_latency_max = 120;
        read_gap_percent = 0;
        ar_ready_percent = 100;
        aw_ready_percent = 100;
        w_ready_percent = 100;
        b_gap_percent = 0;
        write_latency_min = 120;
        write_latency_max = 120;
      end
    endfunction

    function void clear_measurement();
      first_ar_cycle  = -1;
      last_beat_cycle = -1;
      beats_accepted  = 0;
      irq_rise_cycle  = -1;
    endfunction

    function void drop_all();
      pending_reads.delete();
      r_active = 0;
      r_valid  = 0;
      pending_writes.delete();
      write_beats.delete();
      w_beat = 0;
      responses.delete();
      b_valid = 0;
      aw_handshakes = 0;
      w_side_beat = 0;
      w_side_bursts = 0;
      ar_waiting = 0;
    endfunction

    function bit chance(int percent);
      return $urandom_range(0, 99) < percent;
    endfunction

    function void check_address_fields(string channel, bit [3:0] id, bit [39:0] address,
                                       bit [7:0] length, bit [2:0] size, bit [1:0] burst, bit lock,
                                       bit [3:0] cache, bit [2:0] prot, bit [3:0] qos);
      longint unsigned last_byte = longint'(address) + (length + 1) * BUS_BYTES - 1;
      if (id != 0 || size != 3'd5 || burst != 2'b01 || lock != 0 || cache != 4'b0011 ||
          prot != 0 || qos != 0) begin
        csw_log::error($sformatf(
                           "%s %h fields id %0d size %0d burst %0d lock %0d cache %b prot %0d qos %0d",
                           channel,
                           address,
                           id,
                           size,
                           burst,
                           lock,
                           cache,
                           prot,
                           qos
                           ));
      end
      if (address % BUS_BYTES != 0) begin
        csw_log::error($sformatf("%s %h not bus aligned", channel, address));
      end
      if (longint'(address) / BURST_BOUNDARY != last_byte / BURST_BOUNDARY) begin
        csw_log::error(
            $sformatf("%s %h len %0d crosses a 256-byte boundary", channel, address, length + 1));
      end
    endfunction

    task run();
      forever begin
        bit reset_now;
        bit ar_fire;
        bit r_fire;
        bit aw_fire;
        bit w_fire;
        bit b_fire;
        bit irq_now;
        bit [39:0] ar_address;
        bit [7:0] ar_length;
        bit [39:0] aw_address;
        bit [7:0] aw_length;
        csw_ccl_beat_t beat;

        @(negedge vif.clk);
        reset_now = !vif.rst_n;
        ar_fire = vif.arvalid && vif.arready;
        r_fire = vif.rvalid && vif.rready;
        aw_fire = vif.awvalid && vif.awready;
        w_fire = vif.wvalid && vif.wready;
        b_fire = vif.bvalid && vif.bready;
        irq_now = vif.irq;
        ar_address = vif.araddr;
        ar_length = vif.arlen;
        aw_address = vif.awaddr;
        aw_length = vif.awlen;
        beat.data = vif.wdata;
        beat.strobe = vif.wstrb;
        beat.last = vif.wlast;

        if (reset_now) begin
          ar_held = 0;
          aw_held = 0;
          w_held  = 0;
        end
        if (reset_now && was_in_reset) begin
          if (vif.arvalid !== 0 || vif.rready !== 0 || vif.awvalid !== 0 || vif.wvalid !== 0 ||
              vif.bready !== 0) begin
            csw_log::error("memory master valid or ready high in reset");
          end
        end
        if (!reset_now) begin
          // A valid stays high with its payload until the handshake
          if (ar_held && (!vif.arvalid || {vif.araddr, vif.arlen} != ar_request)) begin
            csw_log::error($sformatf("read request %h changed before arready", ar_request));
          end
          if (aw_held && (!vif.awvalid || {vif.awaddr, vif.awlen} != aw_request)) begin
            csw_log::error($sformatf("write request %h changed before awready", aw_request));
          end
          if (w_held && (!vif.wvalid || {vif.wlast, vif.wstrb, vif.wdata} != w_request)) begin
            csw_log::error("write beat changed before wready");
          end
          ar_held = vif.arvalid && !vif.arready;
          aw_held = vif.awvalid && !vif.awready;
          w_held = vif.wvalid && !vif.wready;
          ar_request = {vif.araddr, vif.arlen};
          aw_request = {vif.awaddr, vif.awlen};
          w_request = {vif.wlast, vif.wstrb, vif.wdata};
          if (vif.arvalid && !ar_waiting) begin
            ar_waiting = 1;
            ar_issue_cycle = cycle;
          end
          if (vif.rvalid && !vif.rready) rready_stalls++;
          if (vif.wvalid && w_side_beat == 0 && w_side_bursts + 1 > aw_handshakes + vif.awvalid)
          begin
            csw_log::error("write data ahead of its burst address");
          end
          if (irq_now && !irq_last) begin
            irq_rise_cycle = cycle;
            irq_rises++;
          end
          if (!irq_now && irq_last) begin
            irq_falls++;
            irq_fall_cycles.push_back(cycle);
          end
        end
        irq_last = irq_now;
        was_in_reset = reset_now;

        @(posedge vif.clk);
        cycle++;

        if (reset_now) begin
          drop_all();
          reset_release_cycle  = cycle + 1;
          first_ar_after_reset = -1;
          vif.arready <= 0;
          vif.rvalid  <= 0;
          vif.rlast   <= 0;
          vif.awready <= 0;
          vif.wready  <= 0;
          vif.bvalid  <= 0;
          continue;
        end

        // READ ADDRESS
        if (ar_fire) begin
          csw_ccl_pending_read_t burst;
          ar_waiting = 0;
          check_address_fields("read", vif.arid, ar_address, ar_length, vif.arsize, vif.arburst,
                               vif.arlock, vif.arcache, vif.arprot, vif.arqos);
          burst.address = ar_address;
          burst.beats   = ar_length + 1;
          scoreboard.check_forbidden("read", ar_address, ar_length + 1);
          burst.job = scoreboard.match_read(ar_address, ar_length + 1, ar_issue_cycle);
          burst.ready_cycle = cycle + $urandom_range(read_latency_min, read_latency_max);
          if (first_ar_cycle < 0) first_ar_cycle = cycle - 1;
          if (first_ar_after_reset < 0) first_ar_after_reset = cycle - 1;
          read_bursts++;
          if (pending_reads.size() + r_active >= 32) begin
            csw_log::error("more than 32 read bursts outstanding");
          end
          // No read after a read error until the failed job's beats are in
          if (last_failed_job >= 0 && burst.job != last_failed_job &&
              ar_issue_cycle > last_failure_cycle) begin
            bit waiting = r_active && r_burst.job == last_failed_job;
            foreach (pending_reads[i]) if (pending_reads[i].job == last_failed_job) waiting = 1;
            if (waiting) begin
              csw_log::error($sformatf(
                                 "read %h issued %0d cycles after a read error, before the failed job's beats arrived",
                                 ar_address,
                                 ar_issue_cycle - last_failure_cycle
                                 ));
            end
          end
          pending_reads.push_back(burst);
        end

        // READ DATA
        if (r_fire) begin
          if (r_error && r_burst.job >= 0) begin
            csw_ccl_job job = scoreboard.jobs[r_burst.job];
            job.read_failure_cycle = cycle - 1;
            last_failure_cycle = cycle - 1;
            last_failed_job = r_burst.job;
          end
          last_beat_cycle = cycle - 1;
          beats_accepted++;
          r_valid = 0;
          r_beat++;
          if (r_beat == r_burst.beats) r_active = 0;
        end

        // WRITE ADDRESS
        if (aw_fire) begin
          csw_ccl_write_t burst;
          check_address_fields("write", vif.awid, aw_address, aw_length, vif.awsize, vif.awburst,
                               vif.awlock, vif.awcache, vif.awprot, vif.awqos);
          aw_handshakes++;
          write_bursts++;
          scoreboard.check_forbidden("write", aw_address, aw_length + 1);
          scoreboard.match_write(aw_address, aw_length + 1, burst);
          pending_writes.push_back(burst);
        end

        // WRITE DATA
        if (w_fire) begin
          write_beats.push_back(beat);
          w_side_beat++;
          if (beat.last) begin
            w_side_beat = 0;
            w_side_bursts++;
          end
        end
        while (write_beats.size() > 0 && pending_writes.size() > 0) begin
          csw_ccl_beat_t next = write_beats.pop_front();
          csw_ccl_write_t burst = pending_writes[0];
          int beats = 2 * burst.records;
          memory.write_beat(burst.address + w_beat * BUS_BYTES, next.data, next.strobe);
          scoreboard.check_beat(burst, w_beat, next.data, next.strobe, next.last);
          w_beat++;
          if (w_beat == beats || next.last) begin
            csw_ccl_response_t response;
            response.burst = burst;
            response.ready_cycle = cycle + $urandom_range(write_latency_min, write_latency_max);
            responses.push_back(response);
            void'(pending_writes.pop_front());
            w_beat = 0;
          end
        end

        // WRITE RESPONSE
        if (b_fire) begin
          csw_ccl_response_t done = responses.pop_front();
          scoreboard.write_answered(done.burst);
          b_valid = 0;
        end

        // DRIVE
        vif.arready <= chance(ar_ready_percent);
        if (aw_ready_every > 0) vif.awready <= (cycle % aw_ready_every == 0);
        else vif.awready <= chance(aw_ready_percent);
        if (w_ready_every > 0) vif.wready <= (cycle % w_ready_every == 0);
        else vif.wready <= chance(w_ready_percent);

        if (!r_valid) begin
          if (!r_active && pending_reads.size() > 0 && pending_reads[0].ready_cycle <= cycle) begin
            r_burst  = pending_reads.pop_front();
            r_active = 1;
            r_beat   = 0;
          end
          if (r_active && !chance(read_gap_percent)) begin
            longint unsigned address = r_burst.address + r_beat * BUS_BYTES;
            bit failed = 0;
            if (r_burst.job >= 0) begin
              csw_ccl_job job = scoreboard.jobs[r_burst.job];
              if (job.read_error_beat >= 0 && job.served_beats == job.read_error_beat) begin
                failed = 1;
                job.read_error_sent = 1;
              end
              job.served_beats++;
            end
            vif.rdata <= memory.read_beat(address);
            vif.rresp <= failed ? RESP_SLVERR : RESP_OKAY;
            r_error = failed;
            vif.rlast <= (r_beat == r_burst.beats - 1);
            vif.rid   <= 0;
            r_valid = 1;
          end
        end
        vif.rvalid <= r_valid;

        if (!b_valid && responses.size() > 0 && responses[0].ready_cycle <= cycle && !chance(
                b_gap_percent
            )) begin
          vif.bresp <= responses[0].burst.error ? RESP_SLVERR : RESP_OKAY;
          vif.bid   <= 0;
          b_valid = 1;
        end
        vif.bvalid <= b_valid;
      end
    endtask
  endclass

endpackage
