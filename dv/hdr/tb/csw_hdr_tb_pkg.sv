package csw_hdr_tb_pkg;
  import csw_register_pkg::*;
  import csw_axi_memory_pkg::*;
  import csw_hdr_model_pkg::*;

  localparam int LANES = 8;
  localparam int EXPOSURES = 4;
  localparam int PARAM_SETS = 4;
  localparam int MAX_WIDTH = 4096;
  localparam int MAX_HEIGHT = 4096;
  localparam int BUS_BYTES = 32;
  localparam int SLICE_PIXELS = 128;
  localparam longint unsigned ADDR_MASK = (64'd1 << 40) - 1;

  // REGISTER OFFSETS
  localparam int REG_ID = 'h000;
  localparam int REG_VERSION = 'h004;
  localparam int REG_CAPS0 = 'h008;
  localparam int REG_CAPS1 = 'h00C;
  localparam int REG_IRQ_ENABLE = 'h010;
  localparam int REG_STATUS = 'h014;
  localparam int REG_ERROR = 'h018;
  localparam int REG_DESC_CTRL = 'h100;
  localparam int REG_DESC_SIZE = 'h104;
  localparam int REG_DESC_RAW_STRIDE = 'h108;
  localparam int REG_DESC_OUT_STRIDE = 'h10C;
  localparam int REG_DESC_EXP_LO = 'h110;
  localparam int REG_DESC_PREV_LO = 'h130;
  localparam int REG_DESC_OUT_LO = 'h138;
  localparam int REG_DESC_OUT_HI = 'h13C;
  localparam int REG_DESC_PUSH = 'h180;
  localparam int REG_DONE_HEAD = 'h200;
  localparam int REG_DONE_POP = 'h204;
  localparam int REG_DONE_GHOST = 'h208;
  localparam int REG_DONE_CLIPPED = 'h20C;
  localparam int REG_DONE_MOTION = 'h210;
  localparam int REG_SET = 'h400;
  localparam int SET_WINDOW = 'h80;

  localparam bit [31:0] ID_VALUE = 32'h4353_4844;
  localparam bit [31:0] VERSION_VALUE = 32'h0000_0001;

  // STATUS, ERROR AND RECORD BITS
  localparam int STATUS_BUSY = 1;
  localparam int STATUS_DESC_FULL = 2;
  localparam int STATUS_IRQ = 24;
  localparam int ERROR_QUEUE_OVERFLOW = 0;
  localparam int ERROR_CONFIG = 1;
  localparam int ERROR_READ = 2;
  localparam int ERROR_WRITE = 3;
  localparam int ERROR_LOCKED = 4;
  localparam int RECORD_VALID = 0;
  localparam int RECORD_CONFIG_ERROR = 2;
  localparam int RECORD_READ_ERROR = 3;
  localparam int RECORD_WRITE_ERROR = 4;

  // READ ERROR POSITIONS
  localparam int FAIL_NONE = -1;
  localparam int FAIL_RANDOM = 0;
  localparam int FAIL_FRAME_FIRST = 1;
  localparam int FAIL_FRAME_LAST = 2;
  localparam int FAIL_ROW_FIRST = 3;
  localparam int FAIL_ROW_LAST = 4;

  // JOB OUTCOMES AND EVENTS FOR COVERAGE
  localparam int OUTCOME_CLEAN = 0;
  localparam int OUTCOME_CONFIG = 1;
  localparam int OUTCOME_READ = 2;
  localparam int OUTCOME_WRITE = 3;
  localparam int EVENT_LOCKED_WRITE = 0;
  localparam int EVENT_BARRIER_WAIT = 1;
  localparam int EVENT_BARRIER_FREE = 2;
  localparam int EVENT_QUEUE_OVERFLOW = 3;
  localparam int EVENT_UNMAPPED_READ = 4;
  localparam int EVENT_UNMAPPED_WRITE = 5;
  localparam int EVENT_RESET_READS = 6;
  localparam int EVENT_RESET_WRITES = 7;

  function automatic int desc_count(bit [31:0] status);
    return int'(status[11:8]);
  endfunction

  function automatic int done_count(bit [31:0] status);
    return int'(status[19:16]);
  endfunction

  function automatic longint unsigned round_up(longint unsigned value, longint unsigned step);
    return (value + step - 1) / step * step;
  endfunction

  function automatic csw_hdr_params copy_params(csw_hdr_params p);
    csw_hdr_params copy = new();
    copy.gain = p.gain;
    copy.black = p.black;
    copy.knee = p.knee;
    copy.slope = p.slope;
    copy.base = p.base;
    copy.shift = p.shift;
    copy.saturation = p.saturation;
    copy.diff_shift = p.diff_shift;
    copy.motion_shift = p.motion_shift;
    copy.blend = p.blend;
    return copy;
  endfunction

  function automatic csw_hdr_desc copy_desc(csw_hdr_desc d);
    csw_hdr_desc copy = new();
    copy.exposures = d.exposures;
    copy.format = d.format;
    copy.temporal = d.temporal;
    copy.policy = d.policy;
    copy.barrier = d.barrier;
    copy.set = d.set;
    copy.tag = d.tag;
    copy.width = d.width;
    copy.height = d.height;
    copy.exp_base = d.exp_base;
    copy.prev_base = d.prev_base;
    copy.out_base = d.out_base;
    copy.raw_stride = d.raw_stride;
    copy.out_stride = d.out_stride;
    return copy;
  endfunction

  // MODEL IMAGE
  class csw_hdr_image extends csw_hdr_source;
    csw_sparse_memory memory;

    function new(csw_sparse_memory memory);
      this.memory = memory;
    endfunction

    virtual function int unsigned read16(longint unsigned address);
      return memory.read16(address);
    endfunction

    virtual function int unsigned read32(longint unsigned address);
      return memory.read32(address);
    endfunction
  endclass

  // JOB
  class csw_hdr_job;
    int index;
    csw_hdr_desc desc;
    csw_hdr_params params;
    csw_hdr_result result;
    bit bad;
    csw_hdr_burst_t reads[$];
    int read_beats = 0;
    longint unsigned failed_bursts[$];
    int fail_position = FAIL_NONE;
    bit write_fail = 0;
    longint unsigned write_fail_address;
    int word_index[longint unsigned];
    bit written[];

    // Progress at the ports
    int reads_issued = 0;
    int beats_returned = 0;
    int words_addressed = 0;
    int words_written = 0;
    int bursts_addressed = 0;
    int bursts_answered = 0;
    int mismatches = 0;
    bit order_reported = 0;
    bit write_error_seen = 0;
    bit busy_before = 0;  // earlier jobs had traffic left at submission
    longint submit_cycle = -1;
    longint first_read_cycle = -1;
    longint last_read_cycle = -1;
    longint completion_cycle = -1;
    longint first_write_cycle = -1;
    bit retired = 0;

    function int words();
      return result.word.size();
    endfunction

    function bit [31:0] expected_head();
      bit [31:0] head = 0;
      head[RECORD_VALID] = 1;
      head[RECORD_CONFIG_ERROR] = result.config_error;
      head[RECORD_READ_ERROR] = result.read_error;
      head[RECORD_WRITE_ERROR] = write_fail;
      head[15:8] = desc.tag[7:0];
      return head;
    endfunction

    function int outcome();
      if (result.config_error) return OUTCOME_CONFIG;
      if (result.read_error) return OUTCOME_READ;
      if (write_fail) return OUTCOME_WRITE;
      return OUTCOME_CLEAN;
    endfunction

    // Every read and write of the job is in and answered
    function bit traffic_done();
      return reads_issued == reads.size() && beats_returned == read_beats &&
          words_written == words() && bursts_answered == bursts_addressed;
    endfunction

    function string describe();
      return $sformatf("job %0d (%s)", index, desc.describe());
    endfunction
  endclass

  // COVERAGE
  class csw_hdr_coverage;
    covergroup job_cg with function sample (
        int exposures, bit temporal, bit policy, int outcome
    );
      exposures_cp: coverpoint exposures {bins count[] = {[1 : 4]}; bins bad = default;}
      temporal_cp: coverpoint temporal;
      policy_cp: coverpoint policy;
      outcome_cp: coverpoint outcome {
        bins clean = {OUTCOME_CLEAN};
        bins config_error = {OUTCOME_CONFIG};
        bins read_error = {OUTCOME_READ};
        bins write_error = {OUTCOME_WRITE};
      }
      mix_cross: cross exposures_cp, temporal_cp, policy_cp;
      outcome_cross: cross outcome_cp, temporal_cp;
    endgroup

    covergroup slice_cg with function sample (int bursts, bit partial);
      bursts_cp: coverpoint bursts {bins count[] = {[1 : 6]};}
      partial_cp: coverpoint partial;
      bursts_partial_cross: cross bursts_cp, partial_cp;
    endgroup

    // A job's first read while the job before still has reads in flight
    covergroup boundary_cg with function sample (bit overlapped, bit mix_changed);
      overlapped_cp: coverpoint overlapped;
      mix_cp: coverpoint mix_changed;
      overlap_mix_cross: cross overlapped_cp, mix_cp;
    endgroup

    // A read request held back inside a job well past the slice pacing while the
    // port had room. The ring is not visible at the ports, so a full ring is
    // inferred from this, and the fetch checker does not cover it either.
    covergroup ring_cg with function sample (bit stalled, bit temporal);
      stalled_cp: coverpoint stalled;
      temporal_cp: coverpoint temporal;
      stalled_temporal_cross: cross stalled_cp, temporal_cp;
    endgroup

    covergroup outstanding_cg with function sample (int reads);
      reads_cp: coverpoint reads {
        bins one = {1};
        bins few = {[2 : 15]};
        bins many = {[16 : 31]};
        bins most = {32};
      }
    endgroup

    covergroup event_cg with function sample (int kind);
      kind_cp: coverpoint kind {
        bins locked_write = {EVENT_LOCKED_WRITE};
        bins barrier_wait = {EVENT_BARRIER_WAIT};
        bins barrier_free = {EVENT_BARRIER_FREE};
        bins queue_overflow = {EVENT_QUEUE_OVERFLOW};
        bins unmapped_read = {EVENT_UNMAPPED_READ};
        bins unmapped_write = {EVENT_UNMAPPED_WRITE};
        bins reset_reads = {EVENT_RESET_READS};
        bins reset_writes = {EVENT_RESET_WRITES};
      }
    endgroup

    covergroup error_position_cg with function sample (int position, bit temporal);
      position_cp: coverpoint position {
        bins random = {FAIL_RANDOM};
        bins frame_first = {FAIL_FRAME_FIRST};
        bins frame_last = {FAIL_FRAME_LAST};
        bins row_first = {FAIL_ROW_FIRST};
        bins row_last = {FAIL_ROW_LAST};
      }
      temporal_cp: coverpoint temporal;
      position_temporal_cross: cross position_cp, temporal_cp;
    endgroup

    // Information only: Verilator reports its coverage from its own database
    function void report();
      $display("CSW_INFO coverage job %0.1f slice %0.1f boundary %0.1f ring %0.1f outstanding %0.1f event %0.1f error position %0.1f",
               job_cg.get_coverage(), slice_cg.get_coverage(), boundary_cg.get_coverage(),
               ring_cg.get_coverage(), outstanding_cg.get_coverage(), event_cg.get_coverage(),
               error_position_cg.get_coverage());
    endfunction

    function new();
      job_cg = new();
      slice_cg = new();
      boundary_cg = new();
      outstanding_cg = new();
      ring_cg = new();
      event_cg = new();
      error_position_cg = new();
    endfunction
  endclass

  // SCOREBOARD
  class csw_hdr_scoreboard extends csw_axi_observer;
    csw_hdr_job jobs[$];
    csw_hdr_coverage coverage;
    csw_axi_memory axi;
    int read_job = 0;
    int write_job = 0;
    int retired = 0;
    int epoch = 0;  // first job since the last reset
    csw_hdr_job read_owner[$];
    csw_hdr_job write_owner[int];
    int records_checked = 0;
    int ring_stalls = 0;
    bit verbose = 0;
    longint words_checked = 0;

    function new(csw_hdr_coverage coverage, csw_axi_memory axi);
      this.coverage = coverage;
      this.axi = axi;
    endfunction

    function void add(csw_hdr_job job);
      job.index = jobs.size();
      for (int i = epoch; i < jobs.size(); i++) if (!jobs[i].traffic_done()) job.busy_before = 1;
      jobs.push_back(job);
    endfunction

    // Reads of earlier jobs still to be issued at an address
    function int pending_reads_at(longint unsigned address);
      int count = 0;
      for (int i = read_job; i < jobs.size(); i++) begin
        for (int b = jobs[i].reads_issued; b < jobs[i].reads.size(); b++) begin
          if (jobs[i].reads[b].address == address) count++;
        end
      end
      return count;
    endfunction

    function int pending_writes_at(longint unsigned address);
      int count = 0;
      for (int i = write_job; i < jobs.size(); i++) begin
        if (jobs[i].word_index.exists(address) && jobs[i].word_index[address] >=
            jobs[i].words_addressed) begin
          count++;
        end
      end
      return count;
    endfunction

    function bit inside_frame(longint unsigned base, longint unsigned stride, longint unsigned bytes,
                              int height, longint unsigned first, longint unsigned last);
      longint unsigned row;
      longint unsigned start;
      if (first < base) return 0;
      row = (first - base) / stride;
      if (row >= height) return 0;
      start = base + row * stride;
      return last < start + bytes;
    endfunction

    function bit inside_frames(csw_hdr_job job, longint unsigned address, int beats);
      longint unsigned last = address + longint'(beats) * BUS_BYTES - 1;
      csw_hdr_desc d = job.desc;
      for (int i = 0; i < d.exposures && i < EXPOSURES; i++) begin
        if (inside_frame(d.exp_base[i], d.raw_stride, 2 * d.width, d.height, address, last))
          return 1;
      end
      if (d.temporal && inside_frame(d.prev_base, d.out_stride, 4 * d.width, d.height, address, last))
        return 1;
      return 0;
    endfunction

    // READS
    virtual function void read_burst(csw_axi_burst_t burst);
      csw_hdr_job job;
      csw_hdr_burst_t expected;
      while (read_job < jobs.size() && jobs[read_job].reads_issued == jobs[read_job].reads.size()) begin
        read_job++;
      end
      coverage.outstanding_cg.sample(axi.reads_outstanding);
      if (read_job >= jobs.size()) begin
        csw_log::error($sformatf("read burst %h len %0d with no job reading", burst.address,
                                 burst.beats));
        read_owner.push_back(null);
        return;
      end
      job = jobs[read_job];
      if (job.reads_issued == 0) begin
        first_read(job, burst.cycle);
      end else begin
        bit stalled = burst.idle_cycles > SLICE_PIXELS / LANES + 8;
        coverage.ring_cg.sample(stalled, job.desc.temporal);
        if (stalled) ring_stalls++;
      end
      expected = job.reads[job.reads_issued];
      if (burst.address != expected.address || burst.beats != expected.beats) begin
        csw_log::error($sformatf("read burst %h len %0d, expected %h len %0d, burst %0d of %s",
                                 burst.address, burst.beats, expected.address, expected.beats,
                                 job.reads_issued, job.describe()));
      end
      if (!inside_frames(job, burst.address, burst.beats)) begin
        csw_log::error($sformatf("read burst %h len %0d outside the frames of %s", burst.address,
                                 burst.beats, job.describe()));
      end
      job.reads_issued++;
      read_owner.push_back(job);
    endfunction

    function void first_read(csw_hdr_job job, longint cycle);
      csw_hdr_job previous;
      job.first_read_cycle = cycle;
      if (job.desc.barrier) begin
        for (int i = epoch; i < job.index; i++) begin
          if (jobs[i].words_written != jobs[i].words() ||
              jobs[i].bursts_answered != jobs[i].bursts_addressed) begin
            csw_log::error($sformatf("barrier %s read at %0d before %s retired", job.describe(),
                                     cycle, jobs[i].describe()));
          end
        end
        coverage.event_cg.sample(job.busy_before ? EVENT_BARRIER_WAIT : EVENT_BARRIER_FREE);
      end
      for (int i = job.index - 1; i >= epoch; i--) begin
        if (jobs[i].reads.size() > 0) begin
          previous = jobs[i];
          break;
        end
      end
      if (previous != null) begin
        coverage.boundary_cg.sample(previous.beats_returned < previous.read_beats,
                                    previous.desc.exposures != job.desc.exposures ||
                                        previous.desc.temporal != job.desc.temporal);
      end
    endfunction

    virtual function void read_beat(csw_axi_burst_t burst, int beat, bit [1:0] response,
                                    longint cycle);
      csw_hdr_job job;
      if (read_owner.size() == 0) return;
      job = read_owner[0];
      if (beat == burst.beats - 1) void'(read_owner.pop_front());
      if (job == null) return;
      job.beats_returned++;
      job.last_read_cycle = cycle;
    endfunction

    // WRITES
    virtual function void write_burst(csw_axi_burst_t burst);
      csw_hdr_job job;
      csw_hdr_desc d;
      longint unsigned expected;
      longint unsigned row;
      int column;
      int words;
      while (write_job < jobs.size() && jobs[write_job].words_addressed >= jobs[write_job].words()) begin
        write_job++;
      end
      if (write_job >= jobs.size()) begin
        csw_log::error($sformatf("write burst %h len %0d with no output left to write",
                                 burst.address, burst.beats));
        write_owner[burst.index] = null;
        return;
      end
      job = jobs[write_job];
      d = job.desc;
      expected = job.result.address[job.words_addressed];
      row = (expected - d.out_base) / d.out_stride;
      column = int'((expected - d.out_base - row * d.out_stride) / 4);
      words = 64 - column % 64;
      if (d.width - column < words) words = d.width - column;
      if (job.words() - job.words_addressed < words) words = job.words() - job.words_addressed;
      if (burst.address != expected || burst.beats * 8 != words) begin
        csw_log::error($sformatf("write burst %h len %0d, expected %h len %0d (row %0d column %0d) of %s",
                                 burst.address, burst.beats, expected, (words + 7) / 8, row,
                                 column, job.describe()));
      end
      job.words_addressed += burst.beats * 8;
      job.bursts_addressed++;
      write_owner[burst.index] = job;
    endfunction

    virtual function void write_beat(csw_axi_burst_t burst, int beat, bit [255:0] data,
                                     bit [31:0] strobe, longint cycle);
      csw_hdr_job job;
      if (!write_owner.exists(burst.index) || write_owner[burst.index] == null) return;
      job = write_owner[burst.index];
      if (job.first_write_cycle < 0) job.first_write_cycle = cycle;
      if (strobe != '1) begin
        csw_log::error($sformatf("write strobe %h at %h of %s", strobe,
                                 burst.address + beat * BUS_BYTES, job.describe()));
      end
      for (int j = 0; j < 8; j++) begin
        longint unsigned address = burst.address + beat * BUS_BYTES + 4 * j;
        bit [31:0] word = data[32*j+:32];
        int index;
        if (!job.word_index.exists(address)) begin
          csw_log::error($sformatf("write of %h at %h outside the words of %s", word, address,
                                   job.describe()));
          continue;
        end
        index = job.word_index[address];
        if (job.written[index]) begin
          csw_log::error($sformatf("second write of %h at %h (word %0d) by %s", word, address,
                                   index, job.describe()));
          continue;
        end
        if (index != job.words_written && !job.order_reported) begin
          csw_log::error($sformatf("word %0d at %h of %s written out of raster order, %0d before it",
                                   index, address, job.describe(), job.words_written));
          job.order_reported = 1;
        end
        job.written[index] = 1;
        job.words_written++;
        words_checked++;
        if (word != job.result.word[index]) begin
          job.mismatches++;
          if (job.mismatches <= 8) begin
            csw_log::error($sformatf("word at %h (x %0d y %0d) is %h, expected %h, %s", address,
                                     index % job.desc.width, index / job.desc.width, word,
                                     job.result.word[index], job.describe()));
          end
        end
      end
    endfunction

    virtual function void write_response(csw_axi_burst_t burst, bit [1:0] response, longint cycle);
      csw_hdr_job job;
      if (!write_owner.exists(burst.index)) return;
      job = write_owner[burst.index];
      write_owner.delete(burst.index);
      if (job == null) return;
      job.bursts_answered++;
      if (response != AXI_OKAY) job.write_error_seen = 1;
    endfunction

    // COMPLETION RECORDS
    function void check_record(bit [31:0] head, bit [31:0] ghost, bit [31:0] clipped,
                               bit [31:0] motion, longint cycle);
      csw_hdr_job job;
      bit [31:0] expected;
      if (retired >= jobs.size()) begin
        csw_log::error($sformatf("completion record %h with no job outstanding", head));
        return;
      end
      job = jobs[retired];
      retired++;
      records_checked++;
      if (verbose) begin
        $display("CSW_INFO record of %s: reads %0d to %0d, first write %0d, popped %0d, %0d words",
                 job.describe(), job.first_read_cycle, job.last_read_cycle, job.first_write_cycle,
                 cycle, job.words_written);
      end
      job.retired = 1;
      expected = job.expected_head();
      if (head != expected) begin
        csw_log::error($sformatf("DONE_HEAD %h, expected %h for %s", head, expected,
                                 job.describe()));
      end
      if (ghost != job.result.ghost || clipped != job.result.clipped ||
          motion != job.result.motion) begin
        csw_log::error($sformatf("counts ghost %0d clipped %0d motion %0d, expected %0d %0d %0d for %s",
                                 ghost, clipped, motion, job.result.ghost, job.result.clipped,
                                 job.result.motion, job.describe()));
      end
      if (job.words_written != job.words() || job.bursts_answered != job.bursts_addressed) begin
        csw_log::error($sformatf("%s retired with %0d of %0d words written, %0d of %0d bursts answered",
                                 job.describe(), job.words_written, job.words(),
                                 job.bursts_answered, job.bursts_addressed));
      end
      if (!job.result.read_error && job.reads_issued != job.reads.size()) begin
        csw_log::error($sformatf("%s retired with %0d of %0d read bursts issued", job.describe(),
                                 job.reads_issued, job.reads.size()));
      end
      if (job.mismatches > 0) begin
        csw_log::error($sformatf("%s wrote %0d of its %0d words wrong", job.describe(),
                                 job.mismatches, job.words()));
      end
      if (job.write_fail != job.write_error_seen) begin
        csw_log::error($sformatf("%s planned write error %0d, answered %0d", job.describe(),
                                 job.write_fail, job.write_error_seen));
      end
      coverage.job_cg.sample(job.desc.exposures, job.desc.temporal, job.desc.policy,
                             job.outcome());
    endfunction

    function bit all_retired();
      return retired == jobs.size();
    endfunction

    function bit traffic_done();
      for (int i = epoch; i < jobs.size(); i++) if (!jobs[i].traffic_done()) return 0;
      return read_owner.size() == 0 && write_owner.size() == 0;
    endfunction

    function void check_done();
      for (int i = epoch; i < jobs.size(); i++) begin
        csw_hdr_job job = jobs[i];
        if (job.reads_issued != job.reads.size()) begin
          csw_log::error($sformatf("%s issued %0d of %0d read bursts", job.describe(),
                                   job.reads_issued, job.reads.size()));
        end
        if (job.words_written != job.words()) begin
          csw_log::error($sformatf("%s wrote %0d of %0d words", job.describe(), job.words_written,
                                   job.words()));
        end
        if (!job.retired) csw_log::error($sformatf("%s never retired", job.describe()));
      end
    endfunction

    // Jobs in flight at a reset are dropped from the checks
    function void forget_all();
      for (int i = retired; i < jobs.size(); i++) jobs[i].retired = 1;
      retired = jobs.size();
      read_job = jobs.size();
      write_job = jobs.size();
      epoch = jobs.size();
      read_owner.delete();
      write_owner.delete();
    endfunction
  endclass

  // ENVIRONMENT
  class csw_hdr_env;
    virtual csw_axil_if axil_vif;
    virtual csw_axi_if axi_vif;
    csw_register_driver registers;
    csw_axi_memory axi;
    csw_sparse_memory image_memory;
    csw_hdr_image image;
    csw_hdr_coverage coverage;
    csw_hdr_scoreboard scoreboard;
    bit bus_busy = 0;  // one register access at a time
    csw_hdr_params sets[PARAM_SETS];
    bit [31:0] staged[int];

    // Knobs
    int read_latency = 120;
    int write_latency = 120;
    bit random_backpressure = 0;
    int next_fail_position = FAIL_NONE;  // read error planned for the next submission
    int next_fail_row = -1;  // its row, random when negative
    bit next_write_fail = 0;
    bit wait_for_room = 1;
    bit popping = 1;
    bit irq_done_only = 0;  // IRQ_ENABLE holds DONE alone
    bit pop_busy = 0;

    longint unsigned next_address = 64'h12_0000_0000;
    int next_tag = 1;
    longint irq_rises[$];

    function new(virtual csw_axil_if axil_vif, virtual csw_axi_if axi_vif);
      this.axil_vif = axil_vif;
      this.axi_vif = axi_vif;
      registers = new(axil_vif);
      registers.random_order = 1;
      axi = new(axi_vif);
      axi.name = "memory";
      axi.boundary = 256;
      axi.max_reads = 32;
      axi.max_writes = 32;
      axi.check_fields = 1;
      image_memory = new();
      image = new(image_memory);
      coverage = new();
      scoreboard = new(coverage, axi);
      axi.add_observer(scoreboard);
      forget_state();
      apply_channels();
    endfunction

    function longint cycle();
      return axi.cycle;
    endfunction

    // State that reset returns to zero
    function void forget_state();
      for (int s = 0; s < PARAM_SETS; s++) sets[s] = new();
      for (int address = REG_DESC_CTRL; address <= REG_DESC_OUT_HI; address += 4) begin
        staged[address] = 0;
      end
    endfunction

    // Jobs lost to a reset leave in the image what memory holds at their outputs
    function void forget_jobs();
      for (int i = scoreboard.retired; i < scoreboard.jobs.size(); i++) begin
        csw_hdr_job job = scoreboard.jobs[i];
        foreach (job.result.address[k]) begin
          image_memory.write32(job.result.address[k], axi.memory.read32(job.result.address[k]));
        end
      end
      scoreboard.forget_all();
    endfunction

    // MEMORY
    function void write16(longint unsigned address, int unsigned value);
      axi.memory.write16(address, value);
      image_memory.write16(address, value);
    endfunction

    function void write32(longint unsigned address, int unsigned value);
      axi.memory.write32(address, value);
      image_memory.write32(address, value);
    endfunction

    function int unsigned read32(longint unsigned address);
      return axi.memory.read32(address);
    endfunction

    function void fill_random(longint unsigned address, longint unsigned bytes);
      for (longint unsigned a = address; a < address + bytes; a += BUS_BYTES) begin
        bit [255:0] data;
        for (int i = 0; i < 8; i++) data[32*i+:32] = $urandom();
        axi.memory.write_beat(a, data, '1);
        image_memory.write_beat(a, data, '1);
      end
    endfunction

    function longint unsigned allocate(longint unsigned bytes);
      longint unsigned address = next_address;
      next_address = round_up(next_address + bytes, 256) + 256 * $urandom_range(1, 4);
      return address;
    endfunction

    // CHANNELS
    function void set_latency(int read_cycles, int write_cycles);
      read_latency  = read_cycles;
      write_latency = write_cycles;
      apply_channels();
    endfunction

    function void set_backpressure(bit random_on);
      random_backpressure = random_on;
      apply_channels();
    endfunction

    function void apply_channels();
      if (random_backpressure) begin
        axi.read_latency_min = 1;
        axi.read_latency_max = read_latency;
        axi.write_latency_min = 1;
        axi.write_latency_max = write_latency;
        case ($urandom_range(0, 5))
          // Write side starved, so the pipeline backs up into the landing ring
          0: axi.set_ready(100, 0, $urandom_range(5, 15), $urandom_range(5, 15),
                           $urandom_range(50, 90));
          // Read data trickles in
          1: axi.set_ready($urandom_range(10, 40), $urandom_range(60, 90), 100, 100, 0);
          default: axi.set_ready($urandom_range(30, 80), $urandom_range(10, 40),
                                 $urandom_range(30, 80), $urandom_range(30, 80),
                                 $urandom_range(10, 50));
        endcase
      end else begin
        axi.set_fixed_latency(read_latency, write_latency);
        axi.set_ready(100, 0, 100, 100, 0);
      end
      if (scoreboard.verbose) begin
        $display("CSW_INFO channels at %0d: read latency %0d to %0d, write %0d to %0d, ready ar %0d aw %0d w %0d, gaps r %0d b %0d",
                 cycle(), axi.read_latency_min, axi.read_latency_max, axi.write_latency_min,
                 axi.write_latency_max, axi.ar_ready_percent, axi.aw_ready_percent,
                 axi.w_ready_percent, axi.r_gap_percent, axi.b_gap_percent);
      end
    endfunction

    // REGISTER ACCESS
    task bus_get();
      while (bus_busy) @(posedge axil_vif.clk);
      bus_busy = 1;
    endtask

    function void bus_put();
      bus_busy = 0;
    endfunction

    task write_register(int address, bit [31:0] data, output bit [1:0] response,
                        input bit [3:0] strobe = 4'hF);
      bus_get();
      registers.write(address, data, strobe, response);
      bus_put();
    endtask

    task read_register(int address, output bit [31:0] data, output bit [1:0] response);
      bus_get();
      registers.read(address, data, response);
      bus_put();
    endtask

    task write_okay(int address, bit [31:0] data);
      bit [1:0] response;
      write_register(address, data, response);
      if (response != RESP_OKAY) begin
        csw_log::error($sformatf("write of %h to %h answered %0d", data, address, response));
      end
    endtask

    task read_okay(int address, output bit [31:0] data);
      bit [1:0] response;
      read_register(address, data, response);
      if (response != RESP_OKAY) begin
        csw_log::error($sformatf("read of %h answered %0d", address, response));
      end
    endtask

    task expect_register(int address, bit [31:0] expected, string name);
      bit [31:0] value;
      read_okay(address, value);
      if (value != expected) begin
        csw_log::error($sformatf("%s reads %h, expected %h", name, value, expected));
      end
    endtask

    task read_status(output bit [31:0] status);
      read_okay(REG_STATUS, status);
    endtask

    // COMPLETION RECORDS
    // The registers test keeps IRQ_ENABLE at its reset value
    task start(bit enable_irq = 1);
      if (enable_irq) write_okay(REG_IRQ_ENABLE, 1);
      irq_done_only = enable_irq;
      fork
        pop_records();
        watch_irq();
      join_none
    endtask

    task pop_records();
      forever begin
        @(posedge axil_vif.clk);
        if (popping && axi_vif.rst_n && axil_vif.irq === 1) begin
          pop_busy = 1;
          pop_one();
          pop_busy = 0;
        end
      end
    endtask

    task pop_one();
      bit [31:0] head;
      bit [31:0] ghost;
      bit [31:0] clipped;
      bit [31:0] motion;
      read_okay(REG_DONE_HEAD, head);
      if (!head[RECORD_VALID]) return;
      read_okay(REG_DONE_GHOST, ghost);
      read_okay(REG_DONE_CLIPPED, clipped);
      read_okay(REG_DONE_MOTION, motion);
      write_okay(REG_DONE_POP, 32'h1);
      scoreboard.check_record(head, ghost, clipped, motion, cycle());
    endtask

    // With only IRQ_ENABLE.DONE set, irq rises when a record lands in an empty
    // completion queue. That record is the oldest one not yet popped, because a
    // pop is checked in the cycle of its response and irq falls a cycle later.
    task watch_irq();
      bit last = 0;
      forever begin
        @(negedge axil_vif.clk);
        if (axil_vif.irq === 1 && !last && irq_done_only && axi_vif.rst_n) begin
          irq_rises.push_back(cycle());
          if (scoreboard.retired < scoreboard.jobs.size()) begin
            csw_hdr_job job = scoreboard.jobs[scoreboard.retired];
            job.completion_cycle = cycle();
            if (job.words_written != job.words() || job.bursts_answered != job.bursts_addressed) begin
              csw_log::error($sformatf("record of %s at %0d before its writes were answered (%0d of %0d words, %0d of %0d bursts)",
                                       job.describe(), cycle(), job.words_written, job.words(),
                                       job.bursts_answered, job.bursts_addressed));
            end
          end else begin
            csw_log::error($sformatf("irq rose at %0d with no job outstanding", cycle()));
          end
        end
        last = (axil_vif.irq === 1);
      end
    endtask

    // PARAMETER SETS
    // Polls run in a thread of their own, so that the number of register reads
    // they take does not move the stimulus of the test thread.
    task wait_unlocked(int set);
      fork
        begin
          bit [31:0] status;
          longint started = cycle();
          do begin
            read_status(status);
          end while (status[4+set] && cycle() - started < 2000000);
          if (status[4+set]) csw_log::error($sformatf("set %0d still locked", set));
        end
      join
    endtask

    task configure_set(int set, csw_hdr_params p);
      wait_unlocked(set);
      for (int i = 0; i < p.register_count(); i++) begin
        int offset = p.register_offset(i);
        write_okay(REG_SET + SET_WINDOW * set + offset, p.register_value(offset));
      end
      sets[set] = copy_params(p);
    endtask

    function csw_hdr_params random_params(int kind);
      csw_hdr_params p = new();
      p.randomize_fields(kind);
      return p;
    endfunction

    // DESCRIPTORS
    // A good descriptor with its frames placed and filled with random data
    function csw_hdr_desc new_desc(int exposures, bit temporal, int width, int height,
                                   int format = 1, int set = 0);
      csw_hdr_desc d = new();
      d.exposures = exposures;
      d.temporal = temporal;
      d.width = width;
      d.height = height;
      d.format = format;
      d.set = set;
      d.policy = $urandom_range(0, 1);
      d.barrier = 0;
      d.tag = next_tag % 256;
      next_tag++;
      d.raw_stride = int'(round_up(2 * width, 256)) + 256 * $urandom_range(0, 1);
      d.out_stride = int'(round_up(4 * width, 256)) + 256 * $urandom_range(0, 1);
      for (int i = 0; i < EXPOSURES; i++) begin
        if (i < exposures) begin
          d.exp_base[i] = allocate(longint'(d.raw_stride) * height);
          fill_random(d.exp_base[i], longint'(d.raw_stride) * height);
        end else begin
          d.exp_base[i] = {$urandom(), $urandom()} & ADDR_MASK;
        end
      end
      if (temporal) begin
        d.prev_base = allocate(longint'(d.out_stride) * height);
        fill_random(d.prev_base, longint'(d.out_stride) * height);
      end else begin
        d.prev_base = {$urandom(), $urandom()} & ADDR_MASK;
      end
      d.out_base = allocate(longint'(d.out_stride) * height);
      return d;
    endfunction

    // The frames are placed for the height drawn here, so a caller that needs a
    // taller job asks for it through min_height.
    function csw_hdr_desc random_desc(int max_width = 512, int max_height = 12,
                                      int min_height = 1);
      csw_hdr_desc d;
      d = new_desc($urandom_range(1, 4), $urandom_range(0, 1), 16 * $urandom_range(1, max_width / 16),
                   $urandom_range(min_height, max_height), $urandom_range(0, 3),
                   $urandom_range(0, 3));
      return d;
    endfunction

    // A job that denoises the output of an earlier job in place, behind a barrier
    function csw_hdr_desc in_place_desc(csw_hdr_desc earlier, int exposures);
      csw_hdr_desc d = new_desc(exposures, 0, earlier.width, earlier.height, earlier.format,
                                earlier.set);
      d.temporal = 1;
      d.prev_base = earlier.out_base;
      d.out_base = earlier.out_base;
      d.out_stride = earlier.out_stride;
      d.barrier = 1;
      return d;
    endfunction

    // SUBMISSION
    function void plan_read_error(csw_hdr_job job, int position);
      int count = job.reads.size();
      int per_row;
      int row;
      int burst;
      int beat;
      bit row_chosen;
      if (count == 0 || position == FAIL_NONE) return;
      per_row = count / job.desc.height;
      row = (job.desc.height > 1) ? $urandom_range(1, job.desc.height - 1) : 0;
      row_chosen = next_fail_row >= 0 && next_fail_row < job.desc.height;
      if (row_chosen) row = next_fail_row;
      next_fail_row = -1;
      case (position)
        FAIL_FRAME_FIRST: begin
          burst = 0;
          beat  = 0;
        end
        FAIL_FRAME_LAST: begin
          burst = count - 1;
          beat  = job.reads[burst].beats - 1;
        end
        FAIL_ROW_FIRST: begin
          burst = row * per_row;
          beat  = 0;
        end
        FAIL_ROW_LAST: begin
          burst = (row + 1) * per_row - 1;
          beat  = job.reads[burst].beats - 1;
        end
        default: begin
          burst = $urandom_range(0, count - 1);
          if (row_chosen) burst = row * per_row + $urandom_range(0, per_row - 1);
          beat = $urandom_range(0, job.reads[burst].beats - 1);
        end
      endcase
      job.failed_bursts.push_back(job.reads[burst].address);
      job.fail_position = position;
      axi.fail_read(job.reads[burst].address, beat, scoreboard.pending_reads_at(
                    job.reads[burst].address));
      coverage.error_position_cg.sample(position, job.desc.temporal);
      $display("CSW_INFO read error at burst %0d beat %0d (%h) of %s", burst, beat,
               job.reads[burst].address, job.describe());
    endfunction

    function void plan_write_error(csw_hdr_job job);
      int starts[$];
      longint unsigned address;
      for (int i = 0; i < job.words(); i += 8) begin
        if (i == 0 || job.result.address[i] % 256 == 0 || job.result.address[i] !=
            job.result.address[i-1] + 4) begin
          starts.push_back(i);
        end
      end
      if (starts.size() == 0) return;
      address = job.result.address[starts[$urandom_range(0, starts.size()-1)]];
      job.write_fail = 1;
      job.write_fail_address = address;
      axi.fail_write(address, scoreboard.pending_writes_at(address));
      $display("CSW_INFO write error on the burst at %h of %s", address, job.describe());
    endfunction

    function void sample_slices(csw_hdr_desc d);
      for (int x0 = 0; x0 < d.width; x0 += SLICE_PIXELS) begin
        int pixels = (d.width - x0 < SLICE_PIXELS) ? d.width - x0 : SLICE_PIXELS;
        int bursts = d.exposures + (d.temporal ? (pixels > 64 ? 2 : 1) : 0);
        if (x0 == 0 || pixels < SLICE_PIXELS || x0 + SLICE_PIXELS >= d.width) begin
          coverage.slice_cg.sample(bursts, pixels < SLICE_PIXELS);
        end
      end
    endfunction

    // Predict the job on the model image, which then takes its expected words
    function csw_hdr_job predict(csw_hdr_desc d);
      csw_hdr_job job = new();
      job.desc = copy_desc(d);
      job.params = copy_params(sets[d.set%PARAM_SETS]);
      job.bad = job.desc.bad();
      if (!job.bad) begin
        csw_hdr_model::read_bursts(job.desc, job.reads);
        foreach (job.reads[i]) job.read_beats += job.reads[i].beats;
      end
      job.index = scoreboard.jobs.size();
      plan_read_error(job, next_fail_position);
      next_fail_position = FAIL_NONE;
      job.result = csw_hdr_model::run(job.desc, job.params, image, job.failed_bursts);
      if (job.result.config_error != job.bad) begin
        csw_log::error($sformatf("model config error %0d against bad() %0d for %s",
                                 job.result.config_error, job.bad, job.describe()));
      end
      job.written = new[job.words()];
      foreach (job.result.address[i]) begin
        job.word_index[job.result.address[i]] = i;
        image_memory.write32(job.result.address[i], job.result.word[i]);
      end
      if (next_write_fail) plan_write_error(job);
      next_write_fail = 0;
      if (!job.bad) sample_slices(job.desc);
      return job;
    endfunction

    task program_descriptor(csw_hdr_desc d);
      for (int address = REG_DESC_CTRL; address <= REG_DESC_OUT_HI; address += 4) begin
        bit [31:0] value = d.register_value(address);
        if (staged[address] != value) begin
          write_okay(address, value);
          staged[address] = value;
        end
      end
    endtask

    task wait_room();
      fork
        begin
          bit [31:0] status;
          longint started = cycle();
          do begin
            read_status(status);
            if (status[STATUS_DESC_FULL]) repeat (20) @(posedge axil_vif.clk);
          end while (status[STATUS_DESC_FULL] && cycle() - started < 2000000);
          if (status[STATUS_DESC_FULL]) csw_log::error("descriptor queue never drained");
        end
      join
    endtask

    task submit(csw_hdr_desc d);
      csw_hdr_job job = predict(d);
      program_descriptor(job.desc);
      if (wait_for_room) wait_room();
      job.submit_cycle = cycle();
      scoreboard.add(job);
      write_okay(REG_DESC_PUSH, 32'h1);
    endtask

    task run_jobs(csw_hdr_desc descs[$], int max_cycles = 2000000);
      foreach (descs[i]) submit(descs[i]);
      wait_idle(max_cycles);
    endtask

    // IDLE
    task wait_idle(int max_cycles);
      longint started = cycle();
      while (!(scoreboard.all_retired() && scoreboard.traffic_done() && axi.idle()) &&
             cycle() - started < max_cycles) begin
        @(posedge axil_vif.clk);
      end
      if (!scoreboard.all_retired() || !axi.idle()) begin
        csw_log::error($sformatf("not idle after %0d cycles: %0d of %0d jobs retired, memory %s",
                                 max_cycles, scoreboard.retired, scoreboard.jobs.size(),
                                 axi.idle() ? "idle" : "busy"));
      end
      scoreboard.check_done();
    endtask

    // STATUS and ERROR once everything has retired
    task check_quiet(bit [4:0] error_expected);
      bit [31:0] status;
      bit [31:0] error_bits;
      while (pop_busy) @(posedge axil_vif.clk);
      read_status(status);
      if ((status & 32'h000F_0FF6) != 0) begin
        csw_log::error($sformatf("STATUS %h when idle", status));
      end
      read_okay(REG_ERROR, error_bits);
      if (error_bits != error_expected) begin
        csw_log::error($sformatf("ERROR %h, expected %h", error_bits, error_expected));
      end
    endtask

    task clear_errors();
      write_okay(REG_ERROR, 32'h1F);
    endtask

    task configure_all(int kind);
      for (int s = 0; s < PARAM_SETS; s++) configure_set(s, random_params(kind));
    endtask

    // REGISTERS
    task test_registers();
      bit [31:0] value;
      bit [1:0] response;
      int rw_addresses[$];
      bit [31:0] rw_masks[$];
      int ro_addresses[$] = '{
          REG_ID,
          REG_VERSION,
          REG_CAPS0,
          REG_CAPS1,
          REG_STATUS,
          REG_DONE_HEAD,
          REG_DONE_GHOST,
          REG_DONE_CLIPPED,
          REG_DONE_MOTION
      };
      bit [31:0] set_masks[32];

      // Identification and reset values
      expect_register(REG_ID, ID_VALUE, "ID");
      expect_register(REG_VERSION, VERSION_VALUE, "VERSION");
      expect_register(REG_CAPS0, 32'(LANES) | (EXPOSURES << 8) | (PARAM_SETS << 12), "CAPS0");
      expect_register(REG_CAPS1, {16'(MAX_HEIGHT), 16'(MAX_WIDTH)}, "CAPS1");
      expect_register(REG_STATUS, 0, "STATUS after reset");
      expect_register(REG_ERROR, 0, "ERROR after reset");
      foreach (ro_addresses[i]) begin
        if (ro_addresses[i] >= REG_DONE_HEAD) begin
          expect_register(ro_addresses[i], 0, $sformatf("record register %h after reset",
                                                        ro_addresses[i]));
        end
      end
      expect_register(REG_DESC_PUSH, 0, "DESC_PUSH");
      expect_register(REG_DONE_POP, 0, "DONE_POP");

      // Read-write registers and their reserved bits
      rw_addresses.push_back(REG_IRQ_ENABLE);
      rw_masks.push_back(32'h0000_0003);
      rw_addresses.push_back(REG_DESC_CTRL);
      rw_masks.push_back(32'h00FF_3777);
      rw_addresses.push_back(REG_DESC_SIZE);
      rw_masks.push_back(32'hFFFF_FFFF);
      rw_addresses.push_back(REG_DESC_RAW_STRIDE);
      rw_masks.push_back(32'h00FF_FFFF);
      rw_addresses.push_back(REG_DESC_OUT_STRIDE);
      rw_masks.push_back(32'h00FF_FFFF);
      for (int address = REG_DESC_EXP_LO; address <= REG_DESC_OUT_HI; address += 8) begin
        rw_addresses.push_back(address);
        rw_masks.push_back(32'hFFFF_FFFF);
        rw_addresses.push_back(address + 4);
        rw_masks.push_back(32'h0000_00FF);
      end
      foreach (set_masks[i]) set_masks[i] = 0;
      for (int i = 0; i < 4; i++) set_masks[i] = 32'h000F_FFFF;
      for (int i = 4; i < 12; i++) set_masks[i] = 32'hFFFF_FFFF;
      for (int i = 12; i < 15; i++) set_masks[i] = 32'hFFFF_FFFF;
      for (int i = 15; i < 18; i++) set_masks[i] = 32'h1FFF_FFFF;
      set_masks[18] = 32'h0000_FFFF;
      set_masks[19] = 32'h0000_001F;
      for (int i = 20; i < 23; i++) set_masks[i] = 32'hFFFF_FFFF;
      for (int i = 24; i < 32; i++) set_masks[i] = 32'h01FF_01FF;
      for (int s = 0; s < PARAM_SETS; s++) begin
        for (int i = 0; i < 32; i++) begin
          if (set_masks[i] == 0) continue;
          rw_addresses.push_back(REG_SET + SET_WINDOW * s + 4 * i);
          rw_masks.push_back(set_masks[i]);
        end
      end
      foreach (rw_addresses[i]) begin
        int address = rw_addresses[i];
        bit [31:0] pattern = $urandom();
        bit [3:0] strobe = 4'($urandom_range(1, 14));
        bit [31:0] expected;
        bit blend = address >= REG_SET && (address % SET_WINDOW) >= 'h60;
        expect_register(address, 0, $sformatf("register %h after reset", address));
        write_okay(address, 32'hFFFF_FFFF);
        expected = blend ? 32'h0100_0100 : rw_masks[i];
        expect_register(address, expected, $sformatf("register %h after ones", address));
        write_okay(address, 0);
        write_register(address + $urandom_range(0, 3), pattern, response);
        expected = blend ? {7'd0, clamp_blend(pattern[24:16]), 7'd0, clamp_blend(pattern[8:0])} :
            pattern & rw_masks[i];
        read_register(address + $urandom_range(0, 3), value, response);
        if (value != expected || response != RESP_OKAY) begin
          csw_log::error($sformatf("register %h reads %h (%0d) after %h, expected %h", address,
                                   value, response, pattern, expected));
        end
        write_register(address, ~pattern, response, strobe);
        for (int b = 0; b < 4; b++) if (strobe[b]) expected[8*b+:8] = ~pattern[8*b+:8];
        expected &= rw_masks[i];
        if (blend) expected = {7'd0, clamp_blend(expected[24:16]), 7'd0, clamp_blend(expected[8:0])};
        expect_register(address, expected, $sformatf("register %h after strobe %b", address,
                                                     strobe));
        write_okay(address, 0);
      end
      forget_state();

      // Read-only registers ignore writes
      foreach (ro_addresses[i]) begin
        bit [31:0] old_value;
        read_okay(ro_addresses[i], old_value);
        write_register(ro_addresses[i], 32'hFFFF_FFFF, response);
        if (response != RESP_OKAY) begin
          csw_log::error($sformatf("write to read-only %h answered %0d", ro_addresses[i],
                                   response));
        end
        expect_register(ro_addresses[i], old_value, $sformatf("read-only %h after a write",
                                                              ro_addresses[i]));
      end
      write_okay(REG_ERROR, 32'hFFFF_FFFF);
      expect_register(REG_ERROR, 0, "ERROR after a write of ones");

      // A push without strobes pushes nothing, and a pop of an empty queue is ignored
      write_register(REG_DESC_PUSH, 32'hFFFF_FFFF, response, 4'h0);
      write_register(REG_DONE_POP, 32'hFFFF_FFFF, response);
      repeat (40) @(posedge axil_vif.clk);
      expect_register(REG_STATUS, 0, "STATUS after an empty push and pop");
      expect_register(REG_ERROR, 0, "ERROR after an empty push and pop");

      unmapped_accesses(24);
      check_quiet(0);
    endtask

    function bit [8:0] clamp_blend(bit [8:0] value);
      return (value > 256) ? 9'd256 : value;
    endfunction

    // UNMAPPED
    function bit mapped(int address);
      int word = address & 'hFFC;
      int offset;
      if (word <= REG_ERROR) return 1;
      if (word >= REG_DESC_CTRL && word <= REG_DESC_OUT_HI) return 1;
      if (word == REG_DESC_PUSH) return 1;
      if (word >= REG_DONE_HEAD && word <= REG_DONE_MOTION) return 1;
      if (word >= REG_SET && word < REG_SET + SET_WINDOW * PARAM_SETS) begin
        offset = word % SET_WINDOW;
        return offset != 'h5C;
      end
      return 0;
    endfunction

    task unmapped_accesses(int count);
      int addresses[$] = '{'h01C, 'h0FC, 'h140, 'h17C, 'h184, 'h1FC, 'h214, 'h3FC, 'h45C, 'h4DC,
                           'h55C, 'h5DC, 'h600, 'hFFC};
      bit [31:0] value;
      bit [1:0] response;
      bit [31:0] saved[int];
      int watched[$] = '{REG_IRQ_ENABLE, REG_DESC_CTRL, REG_DESC_SIZE, REG_DESC_OUT_LO, REG_SET,
                         REG_SET + 'h48, REG_SET + 3 * SET_WINDOW + 'h7C};
      for (int i = 0; i < count; i++) begin
        int address;
        do address = $urandom_range(0, 'hFFF); while (mapped(address));
        addresses.push_back(address);
      end
      foreach (watched[i]) begin
        read_okay(watched[i], value);
        saved[watched[i]] = value;
      end
      foreach (addresses[i]) begin
        read_register(addresses[i], value, response);
        coverage.event_cg.sample(EVENT_UNMAPPED_READ);
        if (response != RESP_SLVERR || value != 0) begin
          csw_log::error($sformatf("unmapped read %h answered %0d data %h", addresses[i],
                                   response, value));
        end
        write_register(addresses[i], $urandom(), response, 4'($urandom_range(1, 15)));
        coverage.event_cg.sample(EVENT_UNMAPPED_WRITE);
        if (response != RESP_SLVERR) begin
          csw_log::error($sformatf("unmapped write %h answered %0d", addresses[i], response));
        end
      end
      foreach (watched[i]) begin
        expect_register(watched[i], saved[watched[i]], $sformatf(
                        "register %h after unmapped writes", watched[i]));
      end
    endtask

    task test_unmapped();
      csw_hdr_desc d;
      configure_all(1);
      unmapped_accesses(200);
      check_quiet(0);
      d = new_desc(2, 1, 64, 4);
      submit(d);
      wait_idle(200000);
      check_quiet(0);
    endtask

    // SMOKE AND RANDOM
    task test_smoke();
      csw_hdr_desc descs[$];
      configure_all(1);
      for (int e = 1; e <= EXPOSURES; e++) begin
        descs.push_back(new_desc(e, 0, 64, 4, 1, e - 1));
        descs.push_back(new_desc(e, 1, 144, 3, 1, e - 1));
      end
      foreach (descs[i]) begin
        submit(descs[i]);
        wait_idle(200000);
      end
      check_quiet(0);
    endtask

    task test_random(int count);
      csw_hdr_desc last;
      configure_all(0);
      set_backpressure(1);
      for (int i = 0; i < count; i++) begin
        csw_hdr_desc d;
        if (i % 4 == 0) apply_channels();
        if (last != null && $urandom_range(0, 5) == 0) begin
          d = in_place_desc(last, $urandom_range(1, 4));
        end else if ($urandom_range(0, 7) == 0) begin
          d = random_desc(MAX_WIDTH, 2);
        end else begin
          d = random_desc(512, 10);
        end
        submit(d);
        last = d;
      end
      wait_idle(3000000);
      check_quiet(0);
    endtask

    // Twenty jobs of every mix, a bad descriptor and a barrier job, back to back
    task test_mixed();
      csw_hdr_desc descs[$];
      int bad_at = $urandom_range(2, 17);
      int barrier_at = $urandom_range(2, 17);
      configure_all(1);
      set_latency(150, 80);
      set_backpressure(1);
      if (barrier_at == bad_at) barrier_at = bad_at + 1;
      for (int i = 0; i < 20; i++) begin
        csw_hdr_desc d;
        if (i == barrier_at) begin
          d = in_place_desc(descs[i-1], 1 + i % 4);
        end else begin
          d = new_desc(1 + i % 4, (i / 4) % 2 == 1 || $urandom_range(0, 3) == 0,
                       16 * $urandom_range(1, 24), $urandom_range(1, 8), $urandom_range(0, 3),
                       $urandom_range(0, 3));
          if (i == bad_at) begin
            d.width = d.width + 8;
          end
        end
        descs.push_back(d);
      end
      if (!descs[bad_at].bad()) csw_log::error("the planned bad descriptor passes bad()");
      foreach (descs[i]) submit(descs[i]);
      wait_idle(3000000);
      check_quiet(5'b00010);
      clear_errors();
    endtask

    // QUEUE OVERFLOW
    task test_queue_overflow();
      bit [31:0] status;
      bit [31:0] error_bits;
      csw_hdr_desc extra;
      int pushed = 0;
      configure_all(1);
      axi.ar_ready_percent = 0;
      wait_for_room = 0;
      do begin
        submit(new_desc($urandom_range(1, 4), $urandom_range(0, 1), 32, 2));
        pushed++;
        read_status(status);
      end while (!status[STATUS_DESC_FULL] && pushed < 24);
      $display("CSW_INFO queue full after %0d pushes, STATUS %h", pushed, status);
      if (!status[STATUS_DESC_FULL] || desc_count(status) != 8) begin
        csw_log::error($sformatf("queue not full after %0d pushes, STATUS %h", pushed, status));
      end

      // The extra push is dropped, so the scoreboard never sees it
      extra = new_desc(1, 0, 16, 1);
      program_descriptor(extra);
      write_okay(REG_DESC_PUSH, 32'h1);
      coverage.event_cg.sample(EVENT_QUEUE_OVERFLOW);
      read_status(status);
      read_okay(REG_ERROR, error_bits);
      if (desc_count(status) != 8 || error_bits != 32'h1) begin
        csw_log::error($sformatf("after the extra push STATUS %h ERROR %h", status, error_bits));
      end
      irq_done_only = 0;
      write_okay(REG_IRQ_ENABLE, 2);
      repeat (2) @(posedge axil_vif.clk);
      if (axil_vif.irq !== 1) csw_log::error("no irq with ERROR.QUEUE_OVERFLOW enabled");
      clear_errors();
      repeat (2) @(posedge axil_vif.clk);
      if (axil_vif.irq !== 0) csw_log::error("irq stays high after ERROR was cleared");
      write_okay(REG_IRQ_ENABLE, 1);
      irq_done_only = 1;
      wait_for_room = 1;
      axi.ar_ready_percent = 100;
      wait_idle(1000000);
      check_quiet(0);
    endtask

    // BAD DESCRIPTORS
    task test_bad_descriptor();
      int causes = 21;
      configure_all(1);
      for (int cause = 0; cause < causes; cause++) begin
        csw_hdr_desc d = new_desc($urandom_range(1, 4), cause == 14 || cause == 15, 256, 2);
        bit expect_bad = 1;
        case (cause)
          0: d.exposures = 0;
          1: d.exposures = 5;
          2: d.exposures = 7;
          3: d.format = 4;
          4: d.format = 7;
          5: d.width = 0;
          6: d.width = MAX_WIDTH + 16;
          7: d.width = 264;
          8: d.height = 0;
          9: d.height = MAX_HEIGHT + 1;
          10: d.exp_base[d.exposures-1] += 32;
          11: d.raw_stride += 128;
          12: d.out_base += 64;
          13: d.out_stride += 128;
          14: d.prev_base += 32;
          15: d.raw_stride = 256;
          16: d.out_stride = 768;
          17: d.exp_base[0] += 4;
          // Fields that are not used leave the descriptor good
          18: begin
            if (d.exposures > 1) d.exposures--;
            d.exp_base[3] += 2;
            expect_bad = 0;
          end
          19: begin
            d.prev_base += 32;
            expect_bad = 0;
          end
          default: begin
            d.width = MAX_WIDTH;
            d.height = 1;
            d.raw_stride = 2 * MAX_WIDTH;
            d.out_stride = 4 * MAX_WIDTH;
            d.exp_base[0] = allocate(2 * MAX_WIDTH);
            d.exposures = 1;
            d.temporal = 0;
            d.out_base = allocate(4 * MAX_WIDTH);
            fill_random(d.exp_base[0], 2 * MAX_WIDTH);
            expect_bad = 0;
          end
        endcase
        if (d.bad() != expect_bad) begin
          csw_log::error($sformatf("cause %0d: bad() gives %0d for %s", cause, d.bad(),
                                   d.describe()));
        end
        submit(d);
        submit(new_desc($urandom_range(1, 4), $urandom_range(0, 1), 48, 2));
        if (cause % 5 == 4) wait_idle(500000);
      end
      wait_idle(1000000);
      check_quiet(5'b00010);
      clear_errors();
      expect_register(REG_ERROR, 0, "ERROR after clearing CONFIG");
    endtask

    // LOCKED SETS
    task test_locked_set();
      csw_hdr_params first = random_params(1);
      csw_hdr_params second = random_params(1);
      csw_hdr_desc d;
      bit [31:0] status;
      bit [31:0] value;
      bit [1:0] response;
      int address = REG_SET + SET_WINDOW + 'h48;
      configure_all(1);
      configure_set(1, first);
      axi.ar_ready_percent = 0;
      d = new_desc(2, 1, 64, 4, 1, 1);
      submit(d);
      read_status(status);
      if (!status[5]) csw_log::error($sformatf("set 1 not locked after a push, STATUS %h", status));

      // Writes to the locked set are refused, and other sets stay open
      write_register(address, first.register_value('h48) ^ 32'h0000_0F0F, response);
      coverage.event_cg.sample(EVENT_LOCKED_WRITE);
      if (response != RESP_SLVERR) csw_log::error($sformatf("locked write answered %0d", response));
      expect_register(address, first.register_value('h48), "SATURATION of the locked set");
      write_register(REG_SET + SET_WINDOW + 'h60, 32'h0001_0001, response, 4'h1);
      if (response != RESP_SLVERR) begin
        csw_log::error($sformatf("locked byte write answered %0d", response));
      end
      expect_register(REG_SET + SET_WINDOW + 'h60, first.register_value('h60), "BLEND of the locked set");
      read_okay(REG_ERROR, value);
      if (value != 32'h10) csw_log::error($sformatf("ERROR %h after a locked write", value));
      write_register(REG_SET + 2 * SET_WINDOW + 'h48, sets[2].register_value('h48), response);
      if (response != RESP_OKAY) csw_log::error($sformatf("write to an open set answered %0d", response));

      // A job behind the locked one uses the same set and keeps it locked
      submit(new_desc(1, 0, 32, 2, 1, 1));
      axi.ar_ready_percent = 100;
      wait_idle(500000);
      read_status(status);
      if (status[7:4] != 0) csw_log::error($sformatf("sets still locked when idle, STATUS %h", status));
      write_register(address, second.register_value('h48), response);
      if (response != RESP_OKAY) csw_log::error($sformatf("write after retirement answered %0d", response));
      expect_register(address, second.register_value('h48), "SATURATION after retirement");
      configure_set(1, second);
      submit(new_desc(3, 1, 96, 3, 1, 1));
      wait_idle(500000);
      check_quiet(5'b10000);
      clear_errors();
    endtask

    // READ ERRORS
    task test_read_error(int count);
      configure_all(1);
      set_backpressure(1);
      for (int i = 0; i < count; i++) begin
        csw_hdr_desc d = random_desc(320, 8, 2);
        if (i % 3 == 0) apply_channels();
        next_fail_position = (i % 3 == 2) ? FAIL_NONE : FAIL_RANDOM;
        submit(d);
      end
      wait_idle(2000000);
      check_quiet(5'b00100);
      clear_errors();
    endtask

    task test_read_error_edges();
      int positions[4] = '{FAIL_FRAME_FIRST, FAIL_FRAME_LAST, FAIL_ROW_FIRST, FAIL_ROW_LAST};
      configure_all(1);
      for (int temporal = 0; temporal < 2; temporal++) begin
        foreach (positions[i]) begin
          csw_hdr_desc d = new_desc(2, temporal, 16 * $urandom_range(1, 20), 24);
          next_fail_position = positions[i];
          submit(d);
          submit(new_desc($urandom_range(1, 4), temporal, 80, 3));
        end
      end

      // Row 200 of a tall frame, as the review case has it
      next_fail_position = FAIL_ROW_FIRST;
      next_fail_row = 200;
      submit(new_desc(2, 0, 64, 210));
      wait_idle(3000000);
      check_quiet(5'b00100);
      clear_errors();
    endtask

    // Read errors that arrive while earlier groups still wait in the ring, with
    // the write side slowed so that reads run well ahead of the lanes
    task test_read_error_backlog();
      configure_all(1);
      set_latency(60, 60);
      set_backpressure(0);
      for (int i = 0; i < 12; i++) begin
        csw_hdr_desc d = new_desc(1 + i % 4, i % 3 != 2, 16 * $urandom_range(9, 40),
                                  $urandom_range(3, 8), $urandom_range(0, 3), $urandom_range(0, 3));
        axi.set_ready(100, 0, $urandom_range(3, 10), $urandom_range(3, 10), 0);
        next_fail_position = FAIL_RANDOM;
        next_fail_row = $urandom_range(2, d.height - 1);
        submit(d);
        wait_idle(2000000);
      end
      check_quiet(5'b00100);
      clear_errors();
    endtask

    // Two jobs with read errors back to back and a clean job behind them, whose
    // slices land while the failed jobs drain
    task test_read_error_follow(int rounds);
      configure_all(1);
      set_backpressure(1);
      for (int i = 0; i < rounds; i++) begin
        csw_hdr_desc clean;
        if (i % 4 == 0) apply_channels();
        for (int k = 0; k < 2; k++) begin
          csw_hdr_desc failed = random_desc(320, 8, 2);
          next_fail_position = FAIL_RANDOM;
          submit(failed);
        end
        clean = new_desc($urandom_range(1, 4), $urandom_range(0, 1),
                         256 + 16 * $urandom_range(1, 4), 2, $urandom_range(0, 3),
                         $urandom_range(0, 3));
        submit(clean);
      end
      wait_idle(3000000);
      check_quiet(5'b00100);
      clear_errors();
    endtask

    // WRITE ERRORS
    task test_write_error();
      configure_all(1);
      set_backpressure(1);
      for (int i = 0; i < 10; i++) begin
        csw_hdr_desc d = random_desc(256, 6);
        if (i % 3 == 0) apply_channels();
        next_write_fail = (i % 3 == 1);
        submit(d);
      end
      wait_idle(2000000);
      check_quiet(5'b01000);
      clear_errors();
      expect_register(REG_ERROR, 0, "ERROR after clearing WRITE");
    endtask

    // DESIGN REVIEW CASES
    task test_alternate();
      configure_all(1);
      set_latency(120, 120);
      set_backpressure(0);
      for (int i = 0; i < 10; i++) begin
        csw_hdr_desc d;
        if (i % 2 == 0) d = new_desc(1, 0, 512, 6, 1, 0);
        else d = new_desc(4, 1, 512, 6, 1, 1);
        submit(d);
      end
      wait_idle(2000000);
      set_backpressure(1);
      for (int i = 0; i < 6; i++) begin
        csw_hdr_desc d;
        if (i % 2 == 0) d = new_desc(1, 0, 16 * $urandom_range(1, 64), 4, 1, 2);
        else d = new_desc(4, 1, 16 * $urandom_range(1, 64), 4, 1, 3);
        submit(d);
      end
      wait_idle(2000000);
      check_quiet(0);
    endtask

    task test_widths();
      int widths[5] = '{16, 48, 1040, 4000, MAX_WIDTH};
      configure_all(1);
      set_backpressure(1);
      foreach (widths[i]) begin
        submit(new_desc(1, 1, widths[i], (widths[i] > 1000) ? 3 : 20, 1, 0));
        submit(new_desc(4, 1, widths[i], (widths[i] > 1000) ? 3 : 20, 1, 1));
      end
      for (int i = 0; i < 6; i++) begin
        submit(new_desc((i % 2) ? 4 : 1, 1, 16 * $urandom_range(1, 40), $urandom_range(1, 6), 1,
                        2));
      end
      submit(new_desc(4, 1, 16, 1, 1, 3));
      submit(new_desc(1, 1, MAX_WIDTH, 1, 1, 3));
      wait_idle(3000000);
      check_quiet(0);
    endtask

    // An in-place barrier job behind its source, and a free job behind it
    task test_barrier();
      csw_hdr_desc source;
      csw_hdr_desc again;
      configure_all(1);
      for (int round = 0; round < 3; round++) begin
        set_latency(120, round == 1 ? 400 : 60);
        set_backpressure(round == 2);
        source = new_desc(2, 0, 192, 6, 1, 0);
        submit(source);
        again = in_place_desc(source, 3);
        submit(again);
        submit(new_desc(1, 0, 64, 4, 1, 2));
        submit(in_place_desc(again, 1));
      end
      wait_idle(2000000);
      check_quiet(0);
    endtask

    // MEASUREMENTS
    // One job alone, from its first read request to the completion record
    task measure_job(csw_hdr_desc d, output real rate, output longint tail);
      csw_hdr_job job;
      longint cycles;
      longint outstanding_start;
      longint started;
      wait_idle(2000000);
      outstanding_start = axi.outstanding_sum;
      started = cycle();
      submit(d);
      job = scoreboard.jobs[$];
      wait_idle(4000000);
      cycles = job.completion_cycle - job.first_read_cycle;
      rate = real'(d.width * d.height) / real'(cycles);
      tail = job.completion_cycle - job.last_read_cycle;
      $display("CSW_INFO %s: first read %0d, last read beat %0d, record %0d, %0.1f reads outstanding on average",
               job.describe(), job.first_read_cycle, job.last_read_cycle, job.completion_cycle,
               real'(axi.outstanding_sum - outstanding_start) / real'(cycle() - started));
    endtask

    function csw_hdr_params measure_params();
      csw_hdr_params p = random_params(1);
      return p;
    endfunction

    task measure_rate(string name, int exposures, bit temporal, int latency, real target);
      real rate;
      longint tail;
      set_latency(latency, 120);
      set_backpressure(0);
      measure_job(new_desc(exposures, temporal, 1024, 256, 1, 0), rate, tail);
      $display("CSW_MEASURE %s %0.3f", name, rate);
      if (rate < target) begin
        csw_log::error($sformatf("%s %0.3f pixels a cycle, target %0.1f", name, rate, target));
      end
    endtask

    task test_measure_e2();
      configure_set(0, measure_params());
      measure_rate("e2-read120-pixels-per-cycle", 2, 0, 120, 7.2);
      measure_rate("e2-read253-pixels-per-cycle", 2, 0, 253, 7.2);
      check_quiet(0);
    endtask

    task test_measure_e3t();
      configure_set(0, measure_params());
      measure_rate("e3t-read120-pixels-per-cycle", 3, 1, 120, 2.9);
      measure_rate("e3t-read253-pixels-per-cycle", 3, 1, 253, 2.9);
      check_quiet(0);
    endtask

    task test_measure_e4t();
      configure_set(0, measure_params());
      measure_rate("e4t-read253-pixels-per-cycle", 4, 1, 253, 2.4);
      check_quiet(0);
    endtask

    task test_measure_latency(int height);
      real rate;
      longint tail;
      configure_set(0, measure_params());
      set_latency(120, 120);
      set_backpressure(0);
      for (int temporal = 0; temporal < 2; temporal++) begin
        for (int e = 1; e <= EXPOSURES; e++) begin
          string name = $sformatf("latency-e%0d%s-cycles", e, temporal ? "t" : "");
          measure_job(new_desc(e, temporal, 1024, height, 1, 0), rate, tail);
          $display("CSW_MEASURE %s %0d", name, tail);
          if (tail > 1024 / 8 + 272) begin
            csw_log::error($sformatf("%s: record %0d cycles after the last read beat, limit %0d",
                                     name, tail, 1024 / 8 + 272));
          end
        end
      end
      check_quiet(0);
    endtask
  endclass

endpackage
