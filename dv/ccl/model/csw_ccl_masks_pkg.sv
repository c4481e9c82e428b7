// Test masks and 8-bit images for the CCL testbenches, indexed y * width + x.
`timescale 1ns / 1ps
package csw_ccl_masks_pkg;

  typedef bit csw_ccl_mask_t[];
  typedef int unsigned csw_ccl_image_t[];

  // RANDOM NUMBERS
  // A generator of our own, so the simulators give the same masks for one seed.
  function automatic longint unsigned next_random(ref longint unsigned state);
    longint unsigned mixed;
    state += 64'h9E37_79B9_7F4A_7C15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  // Uniform integer from first to last inclusive
  function automatic int random_range(ref longint unsigned state, input int first, input int last);
    return first + int'(next_random(state) % (longint'(last) - longint'(first) + 1));
  endfunction

  // MASKS

  // Foreground where x + y + phase is even
  function automatic csw_ccl_mask_t checkerboard(int width, int height, int phase);
    csw_ccl_mask_t mask = new[width * height];
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) mask[y*width+x] = ((x + y + phase) % 2) == 0;
    end
    return mask;
  endfunction

  // The first max(1, period / 2) of every period columns when vertical, else of every period rows
  function automatic csw_ccl_mask_t stripes(int width, int height, int period, bit vertical);
    csw_ccl_mask_t mask = new[width * height];
    int thickness = (period / 2 > 0) ? period / 2 : 1;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) mask[y*width+x] = ((vertical ? x : y) % period) < thickness;
    end
    return mask;
  endfunction

  // Teeth of tooth_width columns every tooth_width + gap columns, joined in the last row
  function automatic csw_ccl_mask_t comb(int width, int height, int teeth, int tooth_width,
                                         int gap);
    csw_ccl_mask_t mask = new[width * height];
    int spine_end = -1;
    for (int tooth = 0; tooth < teeth; tooth++) begin
      int first = tooth * (tooth_width + gap);
      for (int x = first; x < first + tooth_width && x < width; x++) begin
        for (int y = 0; y < height; y++) mask[y*width+x] = 1;
        spine_end = x;
      end
    end
    for (int x = 0; x <= spine_end; x++) mask[(height-1)*width+x] = 1;
    return mask;
  endfunction

  // Nested one-pixel square rings at offsets 0, 2, 4 and so on, size x size, depth rings
  // or as many as fit
  function automatic csw_ccl_mask_t rings(int size, int depth);
    csw_ccl_mask_t mask = new[size * size];
    for (int ring = 0; ring < depth; ring++) begin
      int first = 2 * ring;
      int last = size - 1 - 2 * ring;
      if (first > last) break;
      for (int k = first; k <= last; k++) begin
        mask[first*size+k] = 1;
        mask[last*size+k]  = 1;
        mask[k*size+first] = 1;
        mask[k*size+last]  = 1;
      end
    end
    return mask;
  endfunction

  // One-pixel square spiral from the top left corner inwards, with one-pixel gaps
  function automatic csw_ccl_mask_t spiral(int size);
    csw_ccl_mask_t mask = new[size * size];
    int x = 0;
    int y = 0;
    int direction = 0;
    int length = size - 1;
    int repeat_length = 0;
    mask[0] = 1;
    while (length > 0) begin
      for (int step = 0; step < length; step++) begin
        case (direction)
          0: x++;
          1: y++;
          2: x--;
          default: y--;
        endcase
        mask[y*size+x] = 1;
      end
      direction = (direction + 1) % 4;
      // Lengths run size - 1 three times, then size - 3 twice, size - 5 twice and so on
      repeat_length++;
      if (repeat_length == 3 || (repeat_length > 3 && repeat_length % 2 == 1)) length -= 2;
    end
    return mask;
  endfunction

  // Two arms of thickness columns joined by thickness rows at the bottom
  function automatic csw_ccl_mask_t u_shape(int width, int height, int thickness);
    csw_ccl_mask_t mask = new[width * height];
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        mask[y*width+x] = x < thickness || x >= width - thickness || y >= height - thickness;
      end
    end
    return mask;
  endfunction

  // Independent pixels, each foreground with density_percent percent probability
  function automatic csw_ccl_mask_t random(int width, int height, int density_percent,
                                           longint unsigned seed);
    csw_ccl_mask_t   mask = new[width * height];
    longint unsigned state = seed;
    foreach (mask[i]) mask[i] = random_range(state, 0, 99) < density_percent;
    return mask;
  endfunction

  // The 13 x 4 mask of fault C1 in the design review, one blob of area 30 in 8-connectivity
  // and four in 4-connectivity, of areas 1, 3, 3 and 23 in emission order
  function automatic csw_ccl_mask_t c1_mask();
    string rows[4] = '{"1000011101011", "1110100101101", "1001011110000", "1111111110000"};
    csw_ccl_mask_t mask = new[13 * 4];
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 13; x++) mask[y*13+x] = rows[y][x] == "1";
    end
    return mask;
  endfunction

  // IMAGES

  // 255 on foreground and 0 elsewhere
  function automatic csw_ccl_image_t image_from_mask(csw_ccl_mask_t mask);
    csw_ccl_image_t image = new[mask.size()];
    foreach (mask[i]) image[i] = mask[i] ? 255 : 0;
    return image;
  endfunction

  // Uniform 8-bit values
  function automatic csw_ccl_image_t random_values(int width, int height, longint unsigned seed);
    csw_ccl_image_t  image = new[width * height];
    longint unsigned state = seed;
    foreach (image[i]) image[i] = random_range(state, 0, 255);
    return image;
  endfunction

  // Filled ellipses of random centre, angle and semi-axes 4 to 64, value 255 on 0
  function automatic csw_ccl_image_t typical(int width, int height, int ellipses,
                                             longint unsigned seed);
    csw_ccl_image_t  image = new[width * height];
    longint unsigned state = seed;
    for (int ellipse = 0; ellipse < ellipses; ellipse++) begin
      int centre_x = random_range(state, 0, width - 1);
      int centre_y = random_range(state, 0, height - 1);
      longint axis_a = longint'(random_range(state, 4, 64));
      longint axis_b = longint'(random_range(state, 4, 64));
      longint dir_x;
      longint dir_y;
      longint norm;
      longint bound;
      int reach;
      // The direction (dir_x, dir_y) sets the angle, so the test needs no square root:
      // (p / |d|)^2 / a^2 + (q / |d|)^2 / b^2 <= 1 with p and q the rotated offsets.
      do begin
        dir_x = longint'(random_range(state, -64, 64));
        dir_y = longint'(random_range(state, -64, 64));
      end while (dir_x == 0 && dir_y == 0);
      norm  = dir_x * dir_x + dir_y * dir_y;
      bound = axis_a * axis_a * axis_b * axis_b * norm;
      reach = int'((axis_a > axis_b) ? axis_a : axis_b);
      for (int y = centre_y - reach; y <= centre_y + reach; y++) begin
        if (y < 0 || y >= height) continue;
        for (int x = centre_x - reach; x <= centre_x + reach; x++) begin
          longint offset_x = longint'(x) - longint'(centre_x);
          longint offset_y = longint'(y) - longint'(centre_y);
          longint along = offset_x * dir_x + offset_y * dir_y;
          longint across = offset_y * dir_x - offset_x * dir_y;
          if (x < 0 || x >= width) continue;
          if (along * along * axis_b * axis_b + across * across * axis_a * axis_a <= bound)
            image[y*width+x] = 255;
        end
      end
    end
    return image;
  endfunction

endpackage
