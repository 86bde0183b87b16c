// Hit-map encoder and ToT packer against the reference model, every hit map in every format.
module tb_hitmap_encoder;
  import sby_pkg::*;

  import "DPI-C" function int sby_enc_hitmap(
    input int tree,
    input int hitmap,
    output bit [31:0] code
  );
  import "DPI-C" function int sby_enc_tot(
    input int tot_en,
    input int hitmap,
    input bit [63:0] tot,
    output bit [63:0] field
  );

  localparam int unsigned MAX_MAP = (1 << HITMAP_W) - 1;
  localparam int unsigned PASSES = 4;
  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  sby_beat_t in_beat;
  logic in_ready;
  logic enc_valid;
  sby_beat_t enc_beat;
  logic enc_ready;
  logic out_valid;
  sby_beat_t out_beat;
  logic out_ready;
  logic enc_clk_req;
  logic pack_clk_req;

  sby_beat_t expected[$];
  int unsigned cycle = 0;
  int unsigned beats_in = 0;
  int unsigned beats_out = 0;
  int unsigned regions_checked = 0;
  int unsigned stall_cycles = 0;

  always #5 clk = ~clk;

  // DUT
  sby_hitmap_encoder u_encoder (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_valid),
      .i_beat   (in_beat),
      .o_ready  (in_ready),
      .o_valid  (enc_valid),
      .o_beat   (enc_beat),
      .i_ready  (enc_ready),
      .o_clk_req(enc_clk_req)
  );

  sby_tot_packer u_packer (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (enc_valid),
      .i_beat   (enc_beat),
      .o_ready  (enc_ready),
      .o_valid  (out_valid),
      .o_beat   (out_beat),
      .i_ready  (out_ready),
      .o_clk_req(pack_clk_req)
  );

  task automatic fail(input string reason);
    $display("TEST hitmap_encoder FAIL: %s", reason);
    $fatal(1, reason);
  endtask

  // STIMULUS
  function automatic sby_slot_t random_slot(input int hitmap);
    sby_slot_t slot;
    slot = '0;
    slot.valid = 1'b1;
    slot.ev_start = 1'($urandom_range(0, 3) == 0);
    slot.first_in_stream = 1'($urandom);
    slot.tag = TAG_W'($urandom);
    slot.ts = TS_W'($urandom);
    slot.has_region = hitmap != 0;
    slot.ccol = CCOL_W'($urandom_range(1, NUM_CCOL));
    slot.first_in_ccol = 1'($urandom);
    slot.qrow = QROW_W'($urandom_range(0, NUM_QROW - 1));
    slot.islast = 1'($urandom);
    slot.isneighbor = 1'($urandom);
    slot.hitmap = HITMAP_W'(hitmap);
    slot.tot = {$urandom, $urandom};
    slot.ev_end = 1'($urandom_range(0, 3) == 0);
    slot.ev_trunc = slot.ev_end && ($urandom_range(0, 3) == 0);
    // stale values upstream must be overwritten
    slot.hmap_code = HMAP_CODE_W'($urandom);
    slot.hmap_len = HMAP_LEN_W'($urandom);
    slot.tot_field = {$urandom, $urandom};
    slot.tot_len = TOT_LEN_W'($urandom);
    return slot;
  endfunction

  // CHECK
  task automatic check_beat(input sby_beat_t got, input sby_beat_t want);
    bit [31:0] code;
    bit [63:0] field;
    int code_len;
    int tot_len;
    sby_slot_t got_slot;
    sby_slot_t want_slot;
    if (got.fmt !== want.fmt) fail($sformatf("beat %0d: format changed", beats_out));
    for (int k = 0; k < BEAT_SLOTS; k++) begin
      got_slot  = got.slot[k];
      want_slot = want.slot[k];
      if (!want_slot.valid) begin
        if (got_slot.valid !== 1'b0)
          fail($sformatf("beat %0d slot %0d: invalid slot turned valid", beats_out, k));
        continue;
      end
      // pass-through fields
      got_slot.hmap_code  = '0;
      got_slot.hmap_len   = '0;
      got_slot.tot_field  = '0;
      got_slot.tot_len    = '0;
      want_slot.hmap_code = '0;
      want_slot.hmap_len  = '0;
      want_slot.tot_field = '0;
      want_slot.tot_len   = '0;
      if (got_slot !== want_slot) begin
        fail($sformatf(
             "beat %0d slot %0d: pass-through fields differ %h / %h",
             beats_out,
             k,
             got_slot,
             want_slot
             ));
      end
      if (!want.slot[k].has_region) continue;

      code_len = sby_enc_hitmap(int'(want.fmt.tree), int'(want.slot[k].hitmap), code);
      tot_len =
          sby_enc_tot(int'(want.fmt.tot_en), int'(want.slot[k].hitmap), want.slot[k].tot, field);
      if (int'(got.slot[k].hmap_len) != code_len ||
          got.slot[k].hmap_code !== HMAP_CODE_W'(code)) begin
        fail($sformatf(
             "hit map %04h tree %0d: code %h len %0d, model %h len %0d",
             want.slot[k].hitmap,
             want.fmt.tree,
             got.slot[k].hmap_code,
             got.slot[k].hmap_len,
             code,
             code_len
             ));
      end
      if (int'(got.slot[k].tot_len) != tot_len || got.slot[k].tot_field !== TOTS_W'(field)) begin
        fail($sformatf(
             "hit map %04h ToT %h tot_en %0d: field %h len %0d, model %h len %0d",
             want.slot[k].hitmap,
             want.slot[k].tot,
             want.fmt.tot_en,
             got.slot[k].tot_field,
             got.slot[k].tot_len,
             field,
             tot_len
             ));
      end
      regions_checked++;
    end
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog: no progress");
  end

  // SINK
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (expected.size() == 0) fail("beat out with none expected");
      check_beat(out_beat, expected.pop_front());
      beats_out <= beats_out + 1;
    end
    if (rst_n && out_valid && !out_ready) stall_cycles <= stall_cycles + 1;
    out_ready <= ($urandom_range(0, 9) < 7);
  end

  // SOURCE
  initial begin
    int next_map;
    int slots;
    sby_beat_t beat;
    int unsigned seed;

    // Stimulus seed. The draws of this process follow it.
    if ($value$plusargs("SEED=%d", seed)) begin
      if (seed == 0) fail("+SEED=0 is not a reproducible seed");
      $display("seed %0d", seed);
      void'($urandom(seed));
    end

    in_valid  = 1'b0;
    in_beat   = '0;
    out_ready = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    for (int pass = 0; pass < PASSES; pass++) begin
      next_map = 1;
      while (next_map <= MAX_MAP) begin
        beat = '0;
        beat.fmt.tree = pass[0];
        beat.fmt.tot_en = pass[1];
        beat.fmt.chipid_en = 1'($urandom);
        beat.fmt.chip_id = CHIPID_W'($urandom);
        beat.fmt.lane_code = LANE_CODE_W'($urandom_range(0, 2));
        beat.fmt.ts_en = 1'($urandom);
        slots = $urandom_range(1, BEAT_SLOTS);
        for (int k = 0; k < slots; k++) begin
          // one slot in eight carries no region
          if ($urandom_range(0, 7) == 0) begin
            beat.slot[k] = random_slot(0);
            beat.slot[k].ev_start = 1'b1;
          end else if (next_map <= MAX_MAP) begin
            beat.slot[k] = random_slot(next_map);
            next_map++;
          end else begin
            break;
          end
        end
        // idle gaps between beats
        while ($urandom_range(
            0, 3
        ) == 0) begin
          in_valid <= 1'b0;
          in_beat.slot[0] <= random_slot(1);
          @(posedge clk);
        end
        in_valid <= 1'b1;
        in_beat  <= beat;
        @(posedge clk);
        while (!in_ready) @(posedge clk);
        expected.push_back(beat);
        beats_in++;
      end
    end
    in_valid <= 1'b0;

    while (beats_out < beats_in) @(posedge clk);
    repeat (5) @(posedge clk);
    if (expected.size() != 0) fail("beats left over");
    if (regions_checked != PASSES * MAX_MAP) begin
      fail($sformatf("%0d regions checked, %0d sent", regions_checked, PASSES * MAX_MAP));
    end
    if (stall_cycles == 0) fail("no back-pressure seen");
    $display("hitmap_encoder: %0d beats, %0d regions, %0d stalled cycles", beats_out,
             regions_checked, stall_cycles);
    $display("TEST hitmap_encoder PASS");
    $finish;
  end

endmodule
