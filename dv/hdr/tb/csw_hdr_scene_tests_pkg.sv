`timescale 1ns / 1ps
package csw_hdr_scene_tests_pkg;
  import csw_register_pkg::*;
  import csw_hdr_model_pkg::*;
  import csw_hdr_scene_pkg::*;
  import csw_hdr_tb_pkg::*;

  // Scene frames sit apart from the addresses that the environment hands out.
  localparam longint unsigned SCENE_RAW_BASE = 64'h30_0000_0000;
  localparam longint unsigned SCENE_OUT_BASE = 64'h38_0000_0000;
  localparam longint unsigned SCENE_PLANE_BYTES = 64'h10_0000;
  localparam int SCENE_WAIT_CYCLES = 400000;
  localparam real SCENE_NOISE_TARGET = 0.5;

  // LOADING AND PLACEMENT
  function automatic bit load_scene(csw_hdr_scene scene, string name);
    string cases_dir = "dv/tests/cases";
    void'($value$plusargs("CSW_HDR_CASES=%s", cases_dir));
    if (!scene.load({cases_dir, "/hdr_", name, ".txt"})) return 0;
    if (!scene.has_ideal()) begin
      csw_log::error($sformatf("scene %s carries no ideal values", name));
      return 0;
    end
    return 1;
  endfunction

  // Frame f of the scene into output buffer out_buffer, reading buffer prev_buffer
  function automatic csw_hdr_desc scene_desc(csw_hdr_scene scene, int frame, int set,
                                             int out_buffer, int prev_buffer, bit barrier);
    csw_hdr_desc d = new();
    d.exposures = scene.exposures;
    d.format = scene.format;
    d.temporal = scene.temporal(frame);
    d.policy = scene.policy(frame);
    d.barrier = barrier;
    d.set = set;
    d.tag = 8'hC0 + frame;
    d.width = scene.width;
    d.height = scene.height;
    d.raw_stride = ((2 * scene.width + 255) / 256) * 256;
    d.out_stride = ((4 * scene.width + 255) / 256) * 256 + 256;
    for (int i = 0; i < 4; i++) d.exp_base[i] = SCENE_RAW_BASE + (4 * frame + i) * SCENE_PLANE_BYTES;
    d.prev_base = SCENE_OUT_BASE + prev_buffer * SCENE_PLANE_BYTES;
    d.out_base  = SCENE_OUT_BASE + out_buffer * SCENE_PLANE_BYTES;
    return d;
  endfunction

  function automatic void write_raw(csw_hdr_env env, csw_hdr_scene scene, int frame,
                                    csw_hdr_desc d);
    for (int i = 0; i < scene.exposures; i++)
      for (int y = 0; y < scene.height; y++)
        for (int x = 0; x < scene.width; x++)
          env.write16(d.exp_base[i] + y * d.raw_stride + 2 * x, scene.raw(frame, i, x, y));
  endfunction

  function automatic bit [31:0] output_word(csw_hdr_env env, csw_hdr_desc d, int x, int y);
    return env.read32(d.out_base + y * d.out_stride + 4 * x);
  endfunction

  // Every word of a frame against the words the scene script computed
  function automatic void match_script(csw_hdr_env env, csw_hdr_scene scene, int frame,
                                       csw_hdr_desc d, string test);
    int mismatches = 0;
    for (int y = 0; y < scene.height; y++) begin
      for (int x = 0; x < scene.width; x++) begin
        bit [31:0] word = output_word(env, d, x, y);
        if (word != scene.out(frame, x, y)) begin
          mismatches++;
          if (mismatches <= 5)
            csw_log::error($sformatf("%s frame %0d (%0d, %0d): %h, script %h", test, frame, x, y,
                                     word, scene.out(frame, x, y)));
        end
      end
    end
    if (mismatches > 5)
      csw_log::error($sformatf("%s frame %0d: %0d words differ from the script", test, frame,
                               mismatches));
  endfunction

  // STATIC SCENE
  // An unclipped pixel may be off by half a raw step of every exposure it used, times that
  // exposure's gain, plus one output LSB.
  function automatic real static_tolerance(csw_hdr_scene scene, int x, int y);
    bit used[4] = '{1, 0, 0, 0};
    int unsigned gain = 0;
    int unsigned mask = raw_mask(scene.format);
    for (int j = 0; j + 1 < scene.exposures; j++) begin
      int unsigned alpha;
      alpha = csw_hdr_model::knee_alpha(scene.params, j, scene.raw(0, j, x, y) & mask);
      if (alpha == ALPHA_ONE) for (int i = 0; i <= j; i++) used[i] = 0;
      if (alpha > 0) used[j+1] = 1;
    end
    for (int i = 0; i < scene.exposures; i++)
      if (used[i] && scene.params.gain[i] > gain) gain = scene.params.gain[i];
    return 0.5 * gain / 256.0 + 1.0;
  endfunction

  function automatic bit clipped_rule(csw_hdr_scene scene, int x, int y);
    int last = scene.exposures - 1;
    int unsigned raw = scene.raw(0, last, x, y) & raw_mask(scene.format);
    int unsigned black = scene.params.black[last][2*(y%2)+(x%2)];
    longint unsigned dark = (raw > black) ? raw - black : 0;
    return raw >= scene.params.saturation ||
        ((dark * scene.params.gain[last] + 128) >> 8) > VALUE_MAX;
  endfunction

  task automatic scene_static(csw_hdr_env env);
    csw_hdr_scene scene = new();
    csw_hdr_desc d;
    int clipped = 0;
    real worst = 0.0;
    if (!load_scene(scene, "static")) return;
    env.configure_set(1, scene.params);
    d = scene_desc(scene, 0, 1, 0, 0, 0);
    write_raw(env, scene, 0, d);
    env.submit(d);
    env.wait_idle(SCENE_WAIT_CYCLES);

    for (int y = 0; y < scene.height; y++) begin
      for (int x = 0; x < scene.width; x++) begin
        bit [31:0] word = output_word(env, d, x, y);
        bit expected_clipped = clipped_rule(scene, x, y);
        real error;
        real tolerance;
        if (word[WORD_GHOST+:3] != 0 || word[WORD_MOTION+:4] != 0)
          csw_log::error($sformatf("static scene (%0d, %0d): word %h has ghost or motion bits", x,
                                   y, word));
        if (word[WORD_CLIPPED] != expected_clipped)
          csw_log::error($sformatf("static scene (%0d, %0d): clipped %0d, expected %0d", x, y,
                                   word[WORD_CLIPPED], expected_clipped));
        if (expected_clipped) begin
          clipped++;
          continue;
        end
        error = real'(word[23:0]) - scene.ideal(x, y);
        if (error < 0) error = -error;
        tolerance = static_tolerance(scene, x, y);
        if (error / tolerance > worst) worst = error / tolerance;
        if (error > tolerance)
          csw_log::error($sformatf("static scene (%0d, %0d): %0d against ideal %.2f, tolerance %.2f",
                                   x, y, word[23:0], scene.ideal(x, y), tolerance));
      end
    end
    match_script(env, scene, 0, d, "static scene");
    $display("CSW_INFO static scene: %0d clipped pixels, worst error %.3f of its tolerance",
             clipped, worst);
  endtask

  // NOISE SCENE
  // Frame 0 goes to buffer 0. Frames 1 to 4 alternate between buffers 2 and 1, and frames 5
  // to 8 denoise buffer 1 in place, so both layouts of the previous frame run.
  task automatic scene_noise(csw_hdr_env env);
    csw_hdr_scene scene = new();
    csw_hdr_desc descs[$];
    int out_buffer[$];
    real sum_first = 0.0;
    real sum_last = 0.0;
    int count = 0;
    int last;
    real ratio;
    if (!load_scene(scene, "noise")) return;
    if (scene.frames < 2 || scene.temporal(0)) begin
      csw_log::error("noise scene needs a merged frame and denoised frames after it");
      return;
    end
    last = scene.frames - 1;
    env.configure_set(2, scene.params);
    env.set_backpressure(1);
    for (int f = 0; f < scene.frames; f++) begin
      int buffer = (f == 0) ? 0 : (f <= 4 ? 1 + f % 2 : out_buffer[4]);
      int previous = (f == 0) ? 0 : out_buffer[f-1];
      out_buffer.push_back(buffer);
      descs.push_back(scene_desc(scene, f, 2, buffer, previous, f > 0));
      if (scene.temporal(f) != (f > 0))
        csw_log::error($sformatf("noise scene frame %0d has temporal %0d", f, scene.temporal(f)));
      write_raw(env, scene, f, descs[f]);
    end
    foreach (descs[f]) env.submit(descs[f]);
    env.wait_idle(SCENE_WAIT_CYCLES);

    match_script(env, scene, 0, descs[0], "noise scene");
    match_script(env, scene, last, descs[last], "noise scene");
    for (int y = 0; y < scene.height; y++) begin
      for (int x = 0; x < scene.width; x++) begin
        bit [31:0] first = output_word(env, descs[0], x, y);
        bit [31:0] final_word = output_word(env, descs[last], x, y);
        real error_first = real'(first[23:0]) - scene.ideal(x, y);
        real error_last = real'(final_word[23:0]) - scene.ideal(x, y);
        if (first[WORD_CLIPPED] || final_word[WORD_CLIPPED]) continue;
        sum_first += error_first * error_first;
        sum_last += error_last * error_last;
        count++;
      end
    end
    if (count == 0 || sum_first == 0.0) begin
      csw_log::error("noise scene: no unclipped noisy pixel to measure");
      return;
    end
    ratio = $sqrt(sum_last / count) / $sqrt(sum_first / count);
    $display("CSW_INFO noise scene: %0d unclipped pixels, deviation %.2f after frame 0, %.2f after frame %0d",
             count, $sqrt(sum_first / count), $sqrt(sum_last / count), last);
    $display("CSW_MEASURE scene-noise ratio %.3f", ratio);
    if (ratio > SCENE_NOISE_TARGET)
      csw_log::error($sformatf("noise scene: deviation ratio %.3f above %.1f", ratio,
                               SCENE_NOISE_TARGET));
  endtask

  // MOVING SCENE
  task automatic scene_moving(csw_hdr_env env);
    csw_hdr_scene scene = new();
    csw_hdr_desc descs[$];
    if (!load_scene(scene, "moving")) return;
    env.configure_set(3, scene.params);
    env.set_latency(253, 120);
    for (int f = 0; f < scene.frames; f++) begin
      descs.push_back(scene_desc(scene, f, 3, f, f, 0));
      write_raw(env, scene, f, descs[f]);
    end
    foreach (descs[f]) env.submit(descs[f]);
    env.wait_idle(SCENE_WAIT_CYCLES);

    foreach (descs[f]) begin
      int ghosts[3] = '{0, 0, 0};
      for (int y = 0; y < scene.height; y++) begin
        for (int x = 0; x < scene.width; x++) begin
          bit [31:0] word = output_word(env, descs[f], x, y);
          int unsigned moved = scene.moved(x, y);
          for (int j = 0; j < 3; j++) begin
            if (!word[WORD_GHOST+j]) continue;
            ghosts[j]++;
            if (j + 1 >= scene.exposures)
              csw_log::error($sformatf("moving scene frame %0d (%0d, %0d): ghost on pair %0d of %0d exposures",
                                       f, x, y, j, scene.exposures));
            else if (!moved[j])
              csw_log::error($sformatf("moving scene frame %0d (%0d, %0d): ghost on pair %0d in a static area",
                                       f, x, y, j));
          end
        end
      end
      for (int j = 0; j + 1 < scene.exposures; j++)
        if (ghosts[j] == 0)
          csw_log::error($sformatf("moving scene frame %0d: no ghost on pair %0d", f, j));
      match_script(env, scene, f, descs[f], "moving scene");
      $display("CSW_INFO moving scene frame %0d, policy %0d: ghosts %0d %0d %0d", f,
               scene.policy(f), ghosts[0], ghosts[1], ghosts[2]);
    end
  endtask

endpackage
