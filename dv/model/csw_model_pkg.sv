package csw_model_pkg;

  localparam int ADDR_BITS = 40;
  localparam longint unsigned ADDR_MASK = (64'd1 << ADDR_BITS) - 1;
  localparam int BURST_BOUNDARY = 256;
  localparam int MAX_PAIRS = 8;

  // RECORD BITS
  localparam int RECORD_VALID = 0;
  localparam int RECORD_PRIVATE = 1;
  localparam int RECORD_CONFIG_ERROR = 2;
  localparam int RECORD_READ_ERROR = 3;
  localparam int RECORD_WRITE_ERROR = 4;
  localparam int RECORD_BIN_OVERFLOW = 5;

  typedef struct {
    longint unsigned address;
    int beats;
    int job;
    longint unsigned region_end;
  } csw_burst_t;

  // SPARSE BYTE MEMORY
  class csw_memory;
    byte unsigned contents[longint unsigned];

    function byte unsigned read_byte(longint unsigned address);
      address &= ADDR_MASK;
      if (contents.exists(address)) return contents[address];
      return 8'h00;
    endfunction

    function bit is_written(longint unsigned address);
      return contents.exists(address & ADDR_MASK);
    endfunction

    function void write_byte(longint unsigned address, byte unsigned value);
      contents[address & ADDR_MASK] = value;
    endfunction

    function longint unsigned read_word(longint unsigned address);
      longint unsigned word = 0;
      for (int i = 7; i >= 0; i--) word = (word << 8) | read_byte(address + i);
      return word;
    endfunction

    function bit word_written(longint unsigned address);
      for (int i = 0; i < 8; i++) if (!is_written(address + i)) return 0;
      return 1;
    endfunction

    function void forget(longint unsigned address, longint unsigned length);
      for (longint unsigned i = 0; i < length; i++) contents.delete((address + i) & ADDR_MASK);
    endfunction
  endclass

  // JOB DESCRIPTOR
  class csw_job;
    rand bit mode;
    rand bit [1:0] format;
    rand bit [3:0] shift;
    rand bit [2:0] pairs_m1;
    rand bit [7:0] tag;
    rand bit [15:0] width;
    rand bit [15:0] height;
    rand bit [23:0] stride_pad;
    rand bit [12:0] value_bins;
    rand bit [15:0] offset;
    rand bit [12:0] tiles_x;
    rand bit [12:0] tiles_y;
    rand bit [15:0] tile_width;
    rand bit [15:0] tile_height;
    bit [5:0] k1[MAX_PAIRS];
    bit [5:0] k2[MAX_PAIRS];
    bit [23:0] stride;
    longint unsigned source;
    longint unsigned destination;

    // Test knobs, kept by the scoreboard
    int read_error_beat = -1;
    bit write_error = 0;
    int index;

    constraint histogram_shape_c {
      mode == 0;
      width dist {[1 : 96] := 6, [97 : 400] := 1};
      height inside {[1 : 12]};
      stride_pad inside {[0 : 40]};
      tiles_x inside {[1 : 4]};
      tiles_y inside {[1 : 4]};
      tile_width inside {[1 : 40]};
      tile_height inside {[1 : 6]};
      value_bins dist {[1 : 300] := 6, [301 : 4096] := 1};
      shift dist {[0 : 8] := 8, [9 : 15] := 1};
      offset dist {0 := 4, [1 : 300] := 2, [301 : 65535] := 1};
    }

    function void limit_bins(int shared_bins);
      int tiles = tiles_x * tiles_y;
      if (tiles * value_bins > shared_bins) value_bins = shared_bins / tiles;
    endfunction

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

    function void set_stride_from_pad();
      stride = width * pixel_bytes() + stride_pad * pixel_bytes();
    endfunction

    function bit [31:0] register_value(int address);
      case (address)
        'h100: return {8'd0, tag, 5'd0, pairs_m1, shift, format, 1'b0, mode};
        'h104: return source[31:0];
        'h108: return {24'd0, source[39:32]};
        'h10C: return {8'd0, stride};
        'h110: return {height, width};
        'h114: return destination[31:0];
        'h118: return {24'd0, destination[39:32]};
        'h11C: return {19'd0, value_bins};
        'h120: return {16'd0, offset};
        'h124: return {3'd0, tiles_y, 3'd0, tiles_x};
        'h128: return {tile_height, tile_width};
        default: begin
          if (address >= 'h140 && address < 'h160) begin
            int pair = (address - 'h140) / 4;
            return {18'd0, k2[pair], 2'd0, k1[pair]};
          end
          return 0;
        end
      endcase
    endfunction

    function string describe();
      return $sformatf(
          "job %0d tag %0d mode %0d fmt %0d %0dx%0d src %h stride %0d dst %h bins %0d tiles %0dx%0d of %0dx%0d shift %0d offset %0d pairs %0d",
          index, tag, mode, format, width, height, source, stride, destination, value_bins, tiles_x,
          tiles_y, tile_width, tile_height, shift, offset, pairs_m1 + 1);
    endfunction
  endclass

  // TRANSACTION-LEVEL MODEL
  class csw_model;
    int lanes;
    int bus_bytes;
    int words_per_beat;
    int shared_bins;
    int priv_bins;
    int banks;

    function new(bit small_build);
      lanes = small_build ? 4 : 16;
      bus_bytes = small_build ? 8 : 32;
      words_per_beat = bus_bytes / 8;
      shared_bins = small_build ? 1024 : 4096;
      priv_bins = small_build ? 64 : 256;
      banks = small_build ? 8 : 16;
    endfunction

    function bit descriptor_ok(csw_job job);
      int pixel_bytes = job.pixel_bytes();
      if (job.width == 0 || job.height == 0) return 0;
      if (job.source % pixel_bytes != 0 || job.stride % pixel_bytes != 0) return 0;
      if (job.destination % bus_bytes != 0) return 0;
      if (job.mode == 0) begin
        longint product;
        if (job.value_bins == 0 || job.tiles_x == 0 || job.tiles_y == 0) return 0;
        if (job.tile_width == 0 || job.tile_height == 0) return 0;
        product = longint'(job.tiles_x) * job.tiles_y * job.value_bins;
        if (product > shared_bins) return 0;
      end else begin
        if (job.width != job.height) return 0;
        if (job.width[0] || job.width < 4 || job.width > 64) return 0;
        for (int j = 0; j <= job.pairs_m1; j++) begin
          if (job.k1[j] >= job.width || job.k2[j] >= job.width) return 0;
        end
      end
      return 1;
    endfunction

    function bit uses_private(csw_job job);
      if (!descriptor_ok(job)) return 0;
      if (job.mode == 0) return (job.tiles_x * job.tiles_y == 1) && (job.value_bins <= priv_bins);
      return (job.pairs_m1 + 1) * (job.width / 2) <= priv_bins;
    endfunction

    function int word_count(csw_job job);
      if (!descriptor_ok(job)) return 0;
      if (job.mode == 0) return job.tiles_x * job.tiles_y * job.value_bins + 2;
      return (job.pairs_m1 + 1) * (job.width / 2 + 2);
    endfunction

    function int output_beats(csw_job job);
      return (word_count(job) + words_per_beat - 1) / words_per_beat;
    endfunction

    function longint unsigned row_address(csw_job job, int row);
      return (job.source + longint'(row) * job.stride) & ADDR_MASK;
    endfunction

    // Beats of one row, from the beat of its first byte to that of its last
    function int row_beats(csw_job job, int row);
      longint unsigned first = row_address(job, row);
      longint unsigned last = first + job.width * job.pixel_bytes() - 1;
      return int'(last / bus_bytes - first / bus_bytes) + 1;
    endfunction

    function int read_beat_count(csw_job job);
      int total = 0;
      if (!descriptor_ok(job)) return 0;
      for (int row = 0; row < job.height; row++) total += row_beats(job, row);
      return total;
    endfunction

    function void split_bursts(longint unsigned first_beat_address, int beats, int job_index,
                               longint unsigned region_end, ref csw_burst_t bursts[$]);
      longint unsigned address = first_beat_address;
      while (beats > 0) begin
        csw_burst_t burst;
        int room = int'((BURST_BOUNDARY - address % BURST_BOUNDARY) / bus_bytes);
        burst.address = address & ADDR_MASK;
        burst.beats = (beats < room) ? beats : room;
        burst.job = job_index;
        burst.region_end = region_end;
        bursts.push_back(burst);
        beats -= burst.beats;
        address += burst.beats * bus_bytes;
      end
    endfunction

    function void read_bursts(csw_job job, ref csw_burst_t bursts[$]);
      if (!descriptor_ok(job)) return;
      for (int row = 0; row < job.height; row++) begin
        longint unsigned first = row_address(job, row);
        split_bursts(first - first % bus_bytes, row_beats(job, row), job.index, 0, bursts);
      end
    endfunction

    function void write_bursts(csw_job job, ref csw_burst_t bursts[$]);
      int words = word_count(job);
      int beats = (words + words_per_beat - 1) / words_per_beat;
      if (words == 0) return;
      split_bursts(job.destination, beats, job.index, job.destination + 8 * words, bursts);
    endfunction

    function int pixel_value(csw_job job, csw_memory memory, int column, int row);
      longint unsigned address = row_address(job, row) + column * job.pixel_bytes();
      int value = memory.read_byte(address);
      if (job.pixel_bytes() == 2) value |= int'(memory.read_byte(address + 1)) << 8;
      return value & ((1 << job.pixel_bits()) - 1);
    endfunction

    // Job beat index holding the pixel, counted over the rows read before it
    function void count_beats(csw_job job, ref int row_first_beat[]);
      int total = 0;
      row_first_beat = new[job.height];
      for (int row = 0; row < job.height; row++) begin
        row_first_beat[row] = total;
        total += row_beats(job, row);
      end
    endfunction

    function longint round_away(real value);
      if (value >= 0.0) return longint'($floor(value + 0.5));
      return -longint'($floor(-value + 0.5));
    endfunction

    function longint cosine_q17(int phase, int half);
      real pi = 3.14159265358979323846;
      return round_away($cos(pi * phase / half) * 131072.0);
    endfunction

    function longint sine_q17(int phase, int half);
      real pi = 3.14159265358979323846;
      return round_away($sin(pi * phase / half) * 131072.0);
    endfunction

    function longint spectrum_output(longint sum);
      return (sum + 4096) >>> 13;
    endfunction

    // Expected output words; a read error stops counting at its beat
    function void predict(csw_job job, csw_memory memory, ref longint words[$]);
      int row_first_beat[];
      int words_total = word_count(job);
      words.delete();
      if (words_total == 0) return;
      for (int i = 0; i < words_total; i++) words.push_back(0);
      count_beats(job, row_first_beat);

      for (int row = 0; row < job.height; row++) begin
        longint unsigned row_start = row_address(job, row);
        for (int column = 0; column < job.width; column++) begin
          longint unsigned address = row_start + column * job.pixel_bytes();
          int beat = row_first_beat[row] + int'(address / bus_bytes - row_start / bus_bytes);
          int value;
          if (job.read_error_beat >= 0 && beat >= job.read_error_beat) continue;
          value = pixel_value(job, memory, column, row);
          if (job.mode == 0) add_histogram(job, value, column, row, words);
          else add_spectral(job, value, column, row, words);
        end
      end

      if (job.mode == 1) combine(job, words);
    endfunction

    function void add_histogram(csw_job job, int value, int column, int row, ref longint words[$]);
      int bins_total = job.tiles_x * job.tiles_y * job.value_bins;
      int difference = value - int'(job.offset);
      int bin;
      int tile_x;
      int tile_y;
      if (difference < 0) begin
        words[bins_total] += 1;
        return;
      end
      bin = difference >> job.shift;
      if (bin >= job.value_bins) begin
        words[bins_total+1] += 1;
        return;
      end
      tile_x = column / job.tile_width;
      if (tile_x > job.tiles_x - 1) tile_x = job.tiles_x - 1;
      tile_y = row / job.tile_height;
      if (tile_y > job.tiles_y - 1) tile_y = job.tiles_y - 1;
      words[(tile_y*job.tiles_x+tile_x)*job.value_bins+bin] += 1;
    endfunction

    function void add_spectral(csw_job job, int value, int column, int row, ref longint words[$]);
      int n = job.width;
      int half = n / 2;
      for (int j = 0; j <= job.pairs_m1; j++) begin
        int phase = (row * job.k1[j] + column * job.k2[j]) % n;
        if (phase < half) words[j*half+phase] += value;
        else words[j*half+phase-half] -= value;
      end
    endfunction

    function void combine(csw_job job, ref longint words[$]);
      int half = job.width / 2;
      int pairs = job.pairs_m1 + 1;
      for (int j = 0; j < pairs; j++) begin
        longint real_sum = 0;
        longint imaginary_sum = 0;
        for (int p = 0; p < half; p++) begin
          real_sum += words[j*half+p] * cosine_q17(p, half);
          imaginary_sum -= words[j*half+p] * sine_q17(p, half);
        end
        words[pairs*half+2*j] = spectrum_output(real_sum);
        words[pairs*half+2*j+1] = spectrum_output(imaginary_sum);
      end
    endfunction

    function bit [31:0] expected_record(csw_job job);
      bit [31:0] record = 0;
      record[RECORD_VALID] = 1;
      record[15:8] = job.tag;
      if (!descriptor_ok(job)) begin
        record[RECORD_CONFIG_ERROR] = 1;
        return record;
      end
      record[RECORD_PRIVATE] = uses_private(job);
      record[RECORD_READ_ERROR] = (job.read_error_beat >= 0);
      record[RECORD_WRITE_ERROR] = job.write_error;
      return record;
    endfunction
  endclass

endpackage
