`timescale 1ns / 1ps
package csw_hdr_model_pkg;

  // LIMITS AND WIDTHS
  localparam int LANES = 8;
  localparam int MAX_WIDTH = 4096;
  localparam int MAX_HEIGHT = 4096;
  localparam int EXPOSURES = 4;
  localparam int SLICE_PIXELS = 128;
  localparam int PREV_BURST_PIXELS = 64;
  localparam int ALPHA_ONE = 256;
  localparam int VALUE_MAX = 32'hFF_FFFF;
  localparam longint unsigned ADDRESS_MASK = 64'hFF_FFFF_FFFF;

  // REGISTER OFFSETS
  localparam int DESC_CTRL = 'h100;
  localparam int DESC_SIZE = 'h104;
  localparam int DESC_RAW_STRIDE = 'h108;
  localparam int DESC_OUT_STRIDE = 'h10C;
  localparam int DESC_EXP_LO = 'h110;  // plus 8 * i
  localparam int DESC_PREV_LO = 'h130;
  localparam int DESC_PREV_HI = 'h134;
  localparam int DESC_OUT_LO = 'h138;
  localparam int DESC_OUT_HI = 'h13C;

  // Offsets inside a parameter set window
  localparam int SET_GAIN = 'h00;
  localparam int SET_BLACK = 'h10;
  localparam int SET_KNEE = 'h30;
  localparam int SET_GHOST = 'h3C;
  localparam int SET_SATURATION = 'h48;
  localparam int SET_TEMPORAL = 'h4C;
  localparam int SET_MOTION_SHIFT = 'h50;
  localparam int SET_BLEND = 'h60;

  // OUTPUT WORD FIELDS
  localparam int WORD_GHOST = 24;
  localparam int WORD_CLIPPED = 27;
  localparam int WORD_MOTION = 28;
  localparam int FLAG_CLIPPED = 3;

  function automatic int unsigned format_bits(int unsigned format);
    case (format)
      0: return 10;
      1: return 12;
      2: return 14;
      default: return 16;
    endcase
  endfunction

  function automatic int unsigned raw_mask(int unsigned format);
    return (32'd1 << format_bits(format)) - 1;
  endfunction

  // Position of the highest set bit, 0 for 0 and 1
  function automatic int unsigned msb(int unsigned value);
    int unsigned position = 0;
    for (int b = 0; b < 32; b++) if (value[b]) position = b;
    return position;
  endfunction

  // Arithmetic shift toward minus infinity
  function automatic longint floor_shift(longint value, int unsigned amount);
    return value >>> amount;
  endfunction

  function automatic int unsigned pick_range(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  // PARAMETER SET
  class csw_hdr_params;
    int unsigned gain[4];  // Q12.8
    int unsigned black[4][4];  // [exposure][quad position]
    int unsigned knee[3], slope[3], base[3], shift[3];
    int unsigned saturation, diff_shift;
    int unsigned motion_shift[24], blend[16];

    function void randomize_fields(int kind);
      case (kind)
        0: randomize_any(0);
        2: randomize_any(1);
        default: randomize_typical();
      endcase
    endfunction

    // Values are drawn from the whole field range, with the corners and the ranges that keep
    // the arithmetic away from its clamps drawn often enough to matter.
    protected function void randomize_any(bit blend_overrange);
      for (int i = 0; i < 4; i++) begin
        case ($urandom_range(3))
          0: gain[i] = $urandom() & 32'hF_FFFF;
          1: gain[i] = pick_range(0, 1023);
          default: gain[i] = pick_range(128, 65536);
        endcase
        for (int c = 0; c < 4; c++)
          black[i][c] = ($urandom_range(3) == 0) ? ($urandom() & 32'hFFFF) : pick_range(0, 1023);
      end
      for (int j = 0; j < 3; j++) begin
        knee[j]  = ($urandom_range(3) == 0) ? ($urandom() & 32'hFFFF) : pick_range(0, 4095);
        slope[j] = ($urandom_range(3) == 0) ? ($urandom() & 32'hFFFF) : pick_range(0, 2048);
        base[j]  = ($urandom_range(3) == 0) ? ($urandom() & 32'hFF_FFFF) : pick_range(0, 4096);
        shift[j] = $urandom_range(31);
      end
      saturation = ($urandom_range(3) == 0) ? ($urandom() & 32'hFFFF) : pick_range(512, 4095);
      diff_shift = ($urandom_range(3) == 0) ? $urandom_range(31) : $urandom_range(8);
      foreach (motion_shift[k]) motion_shift[k] = $urandom_range(15);
      foreach (blend[k]) begin
        case ($urandom_range(7))
          0: blend[k] = 0;
          1: blend[k] = ALPHA_ONE;
          2: blend[k] = blend_overrange ? pick_range(257, 511) : pick_range(0, 256);
          default: blend[k] = pick_range(0, 256);
        endcase
      end
    endfunction

    // A 12-bit bracket at exposure ratios of 16, knees below saturation of each longer
    // exposure and a blend table that rises with the motion index.
    protected function void randomize_typical();
      int unsigned first_gain = pick_range(256, 1024);
      int unsigned black_level = pick_range(32, 256);
      for (int i = 0; i < 4; i++) begin
        longint unsigned value = longint'(first_gain) << (4 * i);
        gain[i] = (value > 64'hF_FFFF) ? 32'hF_FFFF : int'(value);
        for (int c = 0; c < 4; c++) black[i][c] = black_level + $urandom_range(8);
      end
      for (int j = 0; j < 3; j++) begin
        knee[j]  = pick_range(2800, 3400);
        slope[j] = pick_range(48, 128);
        base[j]  = pick_range(4, 16) * (gain[j+1] >> 8);
        shift[j] = pick_range(2, 5);
      end
      saturation = pick_range(3900, 4095);
      diff_shift = pick_range(1, 6);
      foreach (motion_shift[k]) motion_shift[k] = (k < 8) ? 0 : ((k - 8) / 2 > 15 ? 15 : (k - 8) / 2);
      blend[0] = pick_range(24, 64);
      for (int k = 1; k < 16; k++) begin
        int unsigned next = blend[k-1] + pick_range(0, 32);
        blend[k] = (next > ALPHA_ONE) ? ALPHA_ONE : next;
      end
      blend[15] = ALPHA_ONE;
    endfunction

    // Blend factor as the set holds it
    function int unsigned blend_factor(int index);
      return (blend[index] > ALPHA_ONE) ? ALPHA_ONE : blend[index];
    endfunction

    // The value to write at this offset of the set window
    function bit [31:0] register_value(int offset);
      bit [31:0] value = 0;
      if (offset >= SET_GAIN && offset < SET_BLACK) begin
        value[19:0] = gain[(offset-SET_GAIN)/4];
      end else if (offset >= SET_BLACK && offset < SET_KNEE) begin
        int i = (offset - SET_BLACK) / 8;
        int c = ((offset - SET_BLACK) % 8) / 2;
        value[15:0]  = black[i][c];
        value[31:16] = black[i][c+1];
      end else if (offset >= SET_KNEE && offset < SET_GHOST) begin
        value[15:0]  = knee[(offset-SET_KNEE)/4];
        value[31:16] = slope[(offset-SET_KNEE)/4];
      end else if (offset >= SET_GHOST && offset < SET_SATURATION) begin
        value[23:0]  = base[(offset-SET_GHOST)/4];
        value[28:24] = shift[(offset-SET_GHOST)/4];
      end else if (offset == SET_SATURATION) begin
        value[15:0] = saturation;
      end else if (offset == SET_TEMPORAL) begin
        value[4:0] = diff_shift;
      end else if (offset >= SET_MOTION_SHIFT && offset < SET_MOTION_SHIFT + 12) begin
        int m = (offset - SET_MOTION_SHIFT) / 4;
        for (int k = 0; k < 8; k++) value[4*k+:4] = motion_shift[8*m+k];
      end else if (offset >= SET_BLEND && offset < SET_BLEND + 32) begin
        int m = (offset - SET_BLEND) / 4;
        value[8:0]   = blend[2*m];
        value[24:16] = blend[2*m+1];
      end
      return value;
    endfunction

    // The value a read of this offset returns after register_value was written there
    function bit [31:0] read_value(int offset);
      bit [31:0] value = register_value(offset);
      if (offset >= SET_BLEND && offset < SET_BLEND + 32) begin
        int m = (offset - SET_BLEND) / 4;
        value[8:0]   = blend_factor(2 * m);
        value[24:16] = blend_factor(2 * m + 1);
      end
      return value;
    endfunction

    // Load one register as written; a BLEND entry above 256 is stored as 256
    function void set_register(int offset, bit [31:0] value);
      if (offset >= SET_GAIN && offset < SET_BLACK) begin
        gain[(offset-SET_GAIN)/4] = value[19:0];
      end else if (offset >= SET_BLACK && offset < SET_KNEE) begin
        int i = (offset - SET_BLACK) / 8;
        int c = ((offset - SET_BLACK) % 8) / 2;
        black[i][c]   = value[15:0];
        black[i][c+1] = value[31:16];
      end else if (offset >= SET_KNEE && offset < SET_GHOST) begin
        knee[(offset-SET_KNEE)/4]  = value[15:0];
        slope[(offset-SET_KNEE)/4] = value[31:16];
      end else if (offset >= SET_GHOST && offset < SET_SATURATION) begin
        base[(offset-SET_GHOST)/4]  = value[23:0];
        shift[(offset-SET_GHOST)/4] = value[28:24];
      end else if (offset == SET_SATURATION) begin
        saturation = value[15:0];
      end else if (offset == SET_TEMPORAL) begin
        diff_shift = value[4:0];
      end else if (offset >= SET_MOTION_SHIFT && offset < SET_MOTION_SHIFT + 12) begin
        int m = (offset - SET_MOTION_SHIFT) / 4;
        for (int k = 0; k < 8; k++) motion_shift[8*m+k] = value[4*k+:4];
      end else if (offset >= SET_BLEND && offset < SET_BLEND + 32) begin
        int m = (offset - SET_BLEND) / 4;
        blend[2*m]   = (value[8:0] > ALPHA_ONE) ? ALPHA_ONE : value[8:0];
        blend[2*m+1] = (value[24:16] > ALPHA_ONE) ? ALPHA_ONE : value[24:16];
      end
    endfunction

    // MAPPED OFFSETS
    function int register_count();
      return 31;
    endfunction

    function int register_offset(int index);
      if (index < 4) return SET_GAIN + 4 * index;
      if (index < 12) return SET_BLACK + 4 * (index - 4);
      if (index < 15) return SET_KNEE + 4 * (index - 12);
      if (index < 18) return SET_GHOST + 4 * (index - 15);
      if (index == 18) return SET_SATURATION;
      if (index == 19) return SET_TEMPORAL;
      if (index < 23) return SET_MOTION_SHIFT + 4 * (index - 20);
      return SET_BLEND + 4 * (index - 23);
    endfunction

    function bit is_mapped(int offset);
      for (int index = 0; index < register_count(); index++)
        if (register_offset(index) == offset) return 1;
      return 0;
    endfunction

    function csw_hdr_params copy();
      csw_hdr_params other = new();
      other.gain = gain;
      other.black = black;
      other.knee = knee;
      other.slope = slope;
      other.base = base;
      other.shift = shift;
      other.saturation = saturation;
      other.diff_shift = diff_shift;
      other.motion_shift = motion_shift;
      other.blend = blend;
      return other;
    endfunction

    function string describe();
      string text = "gain";
      foreach (gain[i]) text = {text, $sformatf(" %0d", gain[i])};
      text = {text, " knee"};
      foreach (knee[j]) text = {text, $sformatf(" %0d/%0d", knee[j], slope[j])};
      text = {text, " ghost"};
      foreach (base[j]) text = {text, $sformatf(" %0d>>%0d", base[j], shift[j])};
      return {text, $sformatf(" saturation %0d diff_shift %0d", saturation, diff_shift)};
    endfunction
  endclass

  // JOB DESCRIPTOR
  // Fields are taken at the width of their register fields, as the block sees them.
  class csw_hdr_desc;
    int unsigned exposures, format;
    bit temporal, policy, barrier;
    int unsigned set, tag, width, height;
    longint unsigned exp_base[4], prev_base, out_base;
    int unsigned raw_stride, out_stride;

    function int unsigned exposures_field();
      return exposures & 7;
    endfunction

    function int unsigned format_field();
      return format & 7;
    endfunction

    function int unsigned width_field();
      return width & 16'hFFFF;
    endfunction

    function int unsigned height_field();
      return height & 16'hFFFF;
    endfunction

    function int unsigned raw_stride_field();
      return raw_stride & 24'hFF_FFFF;
    endfunction

    function int unsigned out_stride_field();
      return out_stride & 24'hFF_FFFF;
    endfunction

    function bit bad();
      int unsigned count = exposures_field();
      int unsigned columns = width_field();
      int unsigned rows = height_field();
      if (count == 0 || count > EXPOSURES || format_field() > 3) return 1;
      if (columns == 0 || columns > MAX_WIDTH || columns % 16 != 0) return 1;
      if (rows == 0 || rows > MAX_HEIGHT) return 1;
      for (int i = 0; i < count; i++) if (exp_base[i][7:0] != 0) return 1;
      if (raw_stride_field() % 256 != 0 || out_base[7:0] != 0 || out_stride_field() % 256 != 0)
        return 1;
      if (temporal && prev_base[7:0] != 0) return 1;
      if (raw_stride_field() < 2 * columns || out_stride_field() < 4 * columns) return 1;
      return 0;
    endfunction

    function bit [31:0] register_value(int offset);
      bit [31:0] value = 0;
      case (offset)
        DESC_CTRL: begin
          value[2:0]   = exposures;
          value[6:4]   = format;
          value[8]     = temporal;
          value[9]     = policy;
          value[10]    = barrier;
          value[13:12] = set;
          value[23:16] = tag;
        end
        DESC_SIZE: value = {height[15:0], width[15:0]};
        DESC_RAW_STRIDE: value[23:0] = raw_stride;
        DESC_OUT_STRIDE: value[23:0] = out_stride;
        DESC_PREV_LO: value = prev_base[31:0];
        DESC_PREV_HI: value[7:0] = prev_base[39:32];
        DESC_OUT_LO: value = out_base[31:0];
        DESC_OUT_HI: value[7:0] = out_base[39:32];
        default: begin
          if (offset >= DESC_EXP_LO && offset < DESC_PREV_LO) begin
            int i = (offset - DESC_EXP_LO) / 8;
            if (offset % 8 == 0) value = exp_base[i][31:0];
            else value[7:0] = exp_base[i][39:32];
          end
        end
      endcase
      return value;
    endfunction

    function csw_hdr_desc copy();
      csw_hdr_desc other = new();
      other.exposures = exposures;
      other.format = format;
      other.temporal = temporal;
      other.policy = policy;
      other.barrier = barrier;
      other.set = set;
      other.tag = tag;
      other.width = width;
      other.height = height;
      other.exp_base = exp_base;
      other.prev_base = prev_base;
      other.out_base = out_base;
      other.raw_stride = raw_stride;
      other.out_stride = out_stride;
      return other;
    endfunction

    function string describe();
      string text;
      text = $sformatf("tag %0d E %0d format %0d %0dx%0d set %0d temporal %0d policy %0d barrier %0d",
                       tag, exposures, format, width, height, set, temporal, policy, barrier);
      for (int i = 0; i < exposures_field() && i < EXPOSURES; i++)
        text = {text, $sformatf(" exp%0d %h", i, exp_base[i])};
      text = {text, $sformatf(" raw_stride %0d", raw_stride)};
      if (temporal) text = {text, $sformatf(" prev %h", prev_base)};
      return {text, $sformatf(" out %h out_stride %0d", out_base, out_stride)};
    endfunction
  endclass

  // MEMORY AS THE MODEL READS IT
  virtual class csw_hdr_source;
    pure virtual function int unsigned read16(longint unsigned address);
    pure virtual function int unsigned read32(longint unsigned address);
  endclass

  typedef struct {
    longint unsigned address;
    int beats;
  } csw_hdr_burst_t;

  // A read burst with the pixels of its row that it carries
  typedef struct {
    longint unsigned address;
    int beats;
    int row;
    int first_column;
  } csw_hdr_read_t;

  class csw_hdr_result;
    bit config_error, read_error;
    int unsigned ghost, clipped, motion;
    longint unsigned address[$];
    bit [31:0] word[$];
  endclass

  // REFERENCE MODEL
  class csw_hdr_model;

    static function void read_plan(csw_hdr_desc d, ref csw_hdr_read_t reads[$]);
      int unsigned count = d.exposures_field();
      int unsigned columns = d.width_field();
      int unsigned rows = d.height_field();
      reads.delete();
      if (d.bad()) return;
      for (int y = 0; y < rows; y++) begin
        for (int x0 = 0; x0 < columns; x0 += SLICE_PIXELS) begin
          int n = (columns - x0 < SLICE_PIXELS) ? columns - x0 : SLICE_PIXELS;
          csw_hdr_read_t read;
          read.row = y;
          for (int i = 0; i < count; i++) begin
            read.address = (d.exp_base[i] + longint'(y) * d.raw_stride_field() + 2 * x0) & ADDRESS_MASK;
            read.beats = n / 16;
            read.first_column = x0;
            reads.push_back(read);
          end
          if (d.temporal) begin
            longint unsigned address;
            address = (d.prev_base + longint'(y) * d.out_stride_field() + 4 * x0) & ADDRESS_MASK;
            read.address = address;
            read.beats = ((n < PREV_BURST_PIXELS) ? n : PREV_BURST_PIXELS) / 8;
            read.first_column = x0;
            reads.push_back(read);
            if (n > PREV_BURST_PIXELS) begin
              read.address = (address + 256) & ADDRESS_MASK;
              read.beats = (n - PREV_BURST_PIXELS) / 8;
              read.first_column = x0 + PREV_BURST_PIXELS;
              reads.push_back(read);
            end
          end
        end
      end
    endfunction

    static function void read_bursts(csw_hdr_desc d, ref csw_hdr_burst_t bursts[$]);
      csw_hdr_read_t reads[$];
      read_plan(d, reads);
      bursts.delete();
      foreach (reads[k]) begin
        csw_hdr_burst_t burst;
        burst.address = reads[k].address;
        burst.beats = reads[k].beats;
        bursts.push_back(burst);
      end
    endfunction

    // Knee factor of a pair from the longer exposure's raw value
    static function int unsigned knee_alpha(csw_hdr_params p, int pair, int unsigned raw);
      longint unsigned product;
      if (raw <= p.knee[pair]) return 0;
      product = (longint'(raw - p.knee[pair]) * p.slope[pair]) >> 8;
      return (product > ALPHA_ONE) ? ALPHA_ONE : int'(product);
    endfunction

    // raw holds the values already masked to the job's format
    static function void merge_pixel(csw_hdr_params p, int exposures, bit policy, int x, int y,
                                     int unsigned raw[4], output int unsigned value,
                                     output bit [3:0] flags);
      int c = 2 * (y % 2) + (x % 2);
      longint dark[4];
      longint scaled[4];
      longint unsigned product;
      longint acc;
      int last = exposures - 1;
      flags = 0;

      // Linearize
      for (int i = 0; i < exposures; i++) begin
        dark[i] = (raw[i] > p.black[i][c]) ? longint'(raw[i] - p.black[i][c]) : 0;
        product = (dark[i] * p.gain[i] + 128) >> 8;
        scaled[i] = (product > VALUE_MAX) ? VALUE_MAX : longint'(product);
      end

      // Blend the pairs, longest first
      acc = scaled[0];
      for (int j = 0; j < last; j++) begin
        int alpha = int'(knee_alpha(p, j, raw[j]));
        longint difference = scaled[j+1] - acc;
        longint magnitude = (difference < 0) ? -difference : difference;
        longint threshold = p.base[j] + ((p.shift[j] >= 24) ? 0 : (scaled[j+1] >> p.shift[j]));
        if (alpha > 0 && alpha < ALPHA_ONE && magnitude > threshold) begin
          flags[j] = 1;
          alpha = policy ? ALPHA_ONE : 0;
        end
        acc = acc + floor_shift(longint'(alpha) * difference + 128, 8);
      end
      value = int'(acc);

      // Clipped
      product = (dark[last] * p.gain[last] + 128) >> 8;
      flags[FLAG_CLIPPED] = (raw[last] >= p.saturation) || (product > VALUE_MAX);
    endfunction

    // Output value and motion index of one pixel from its merged value, previous value and
    // window sum
    static function void denoise_pixel(csw_hdr_params p, int unsigned merged, int unsigned previous,
                                       int unsigned window, output int unsigned value,
                                       output int unsigned kidx);
      int unsigned index = window >> p.motion_shift[msb(previous)];
      longint difference = longint'(merged) - longint'(previous);
      longint factor;
      kidx = (index > 15) ? 15 : index;
      factor = longint'(p.blend_factor(kidx));
      value = int'(longint'(previous) + floor_shift(factor * difference + 128, 8));
    endfunction

    static function int unsigned difference_q(csw_hdr_params p, int unsigned merged,
                                              int unsigned previous);
      longint difference = longint'(merged) - longint'(previous);
      longint unsigned magnitude = (difference < 0) ? -difference : difference;
      longint unsigned shifted = (p.diff_shift >= 32) ? 0 : (magnitude >> p.diff_shift);
      return (shifted > 255) ? 255 : int'(shifted);
    endfunction

    // Every output word of the error-free job, index y * WIDTH + x
    static function void frame_words(csw_hdr_desc d, csw_hdr_params p, csw_hdr_source memory,
                                     ref bit [31:0] words[]);
      int unsigned count = d.exposures_field();
      int unsigned columns = d.width_field();
      int unsigned rows = d.height_field();
      int unsigned mask = raw_mask(d.format_field());
      int unsigned merged[];
      int unsigned previous[];
      int unsigned q[];
      bit [3:0] flags[];
      merged = new[columns * rows];
      previous = new[columns * rows];
      q = new[columns * rows];
      flags = new[columns * rows];
      words = new[columns * rows];

      // Merge
      for (int y = 0; y < rows; y++) begin
        for (int x = 0; x < columns; x++) begin
          int unsigned raw[4] = '{0, 0, 0, 0};
          int k = y * columns + x;
          for (int i = 0; i < count; i++) begin
            longint unsigned address;
            address = (d.exp_base[i] + longint'(y) * d.raw_stride_field() + 2 * x) & ADDRESS_MASK;
            raw[i] = memory.read16(address) & mask;
          end
          merge_pixel(p, count, d.policy, x, y, raw, merged[k], flags[k]);
          if (d.temporal) begin
            longint unsigned address;
            address = (d.prev_base + longint'(y) * d.out_stride_field() + 4 * x) & ADDRESS_MASK;
            previous[k] = memory.read32(address) & VALUE_MAX;
            q[k] = difference_q(p, merged[k], previous[k]);
          end
        end
      end

      // Denoise over the 3x3 window with the edges repeated
      for (int y = 0; y < rows; y++) begin
        for (int x = 0; x < columns; x++) begin
          int k = y * columns + x;
          int unsigned value = merged[k];
          int unsigned kidx = 0;
          if (d.temporal) begin
            int unsigned window = 0;
            for (int dy = -1; dy <= 1; dy++) begin
              for (int dx = -1; dx <= 1; dx++) begin
                int wy = y + dy;
                int wx = x + dx;
                if (wy < 0) wy = 0;
                if (wy >= rows) wy = rows - 1;
                if (wx < 0) wx = 0;
                if (wx >= columns) wx = columns - 1;
                window += q[wy*columns+wx];
              end
            end
            denoise_pixel(p, merged[k], previous[k], window, value, kidx);
          end
          words[k] = {kidx[3:0], flags[k], value[23:0]};
        end
      end
    endfunction

    // Groups received before the first group that reads a failed burst, in raster order;
    // WIDTH / 8 * HEIGHT when no burst of the job failed
    static function int received_groups(csw_hdr_desc d, longint unsigned failed_bursts[$]);
      csw_hdr_read_t reads[$];
      int groups = d.width_field() / LANES;
      int first = groups * d.height_field();
      read_plan(d, reads);
      foreach (reads[k]) begin
        int group = reads[k].row * groups + reads[k].first_column / LANES;
        if (group < first) begin
          foreach (failed_bursts[f]) begin
            if ((failed_bursts[f] & ADDRESS_MASK) == reads[k].address) begin
              first = group;
              break;
            end
          end
        end
      end
      return first;
    endfunction

    // The same by position in read_bursts order, for frames that overlap, where one start
    // address can belong to several bursts of the job
    static function int received_groups_by_index(csw_hdr_desc d, int failed_indices[$]);
      csw_hdr_read_t reads[$];
      int groups = d.width_field() / LANES;
      int first = groups * d.height_field();
      read_plan(d, reads);
      foreach (failed_indices[f]) begin
        int k = failed_indices[f];
        if (k >= 0 && k < reads.size()) begin
          int group = reads[k].row * groups + reads[k].first_column / LANES;
          if (group < first) first = group;
        end
      end
      return first;
    endfunction

    static function csw_hdr_result run(csw_hdr_desc d, csw_hdr_params p, csw_hdr_source memory,
                                       longint unsigned failed_bursts[$]);
      if (d.bad()) return run_received(d, p, memory, 0);
      return run_received(d, p, memory, received_groups(d, failed_bursts));
    endfunction

    static function csw_hdr_result run_by_index(csw_hdr_desc d, csw_hdr_params p,
                                                csw_hdr_source memory, int failed_indices[$]);
      if (d.bad()) return run_received(d, p, memory, 0);
      return run_received(d, p, memory, received_groups_by_index(d, failed_indices));
    endfunction

    // A job whose input counts as received for its first groups in raster order
    static function csw_hdr_result run_received(csw_hdr_desc d, csw_hdr_params p,
                                                csw_hdr_source memory, int received);
      csw_hdr_result result = new();
      bit [31:0] words[];
      int columns;
      int rows;
      int groups;
      if (d.bad()) begin
        result.config_error = 1;
        return result;
      end
      columns = d.width_field();
      rows = d.height_field();
      groups = columns / LANES;
      result.read_error = received < groups * rows;
      frame_words(d, p, memory, words);

      // Words written, in raster order
      for (int y = 0; y < rows; y++) begin
        for (int g = 0; g < groups; g++) begin
          if (result.read_error) begin
            int below = (y + 1) * groups + ((g + 1 < groups) ? g + 1 : groups - 1);
            if (y >= rows - 1 || below >= received) continue;
          end
          for (int l = 0; l < LANES; l++) begin
            int x = g * LANES + l;
            bit [31:0] word = words[y*columns+x];
            result.address.push_back((d.out_base + longint'(y) * d.out_stride_field() + 4 * x)
                                     & ADDRESS_MASK);
            result.word.push_back(word);
            if (word[WORD_GHOST+:3] != 0) result.ghost++;
            if (word[WORD_CLIPPED]) result.clipped++;
            if (word[WORD_MOTION+:4] == 15) result.motion++;
          end
        end
      end
      return result;
    endfunction
  endclass

endpackage
