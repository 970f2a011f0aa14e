// gsic_buf against a reference model of its stores, random traffic that
// keeps to the single-port rules, every read checked one cycle later.
module tb_buf #(
    parameter int NUM_ANT = 64,
    parameter int MAX_LAYERS = 16,
    parameter string NAME = "tb_buf"
);

  localparam int LANE_W = NUM_ANT * 32;
  // One H segment is a bus beat of 32 antennas, or the whole column below
  localparam int SEG_W = (NUM_ANT < 32 ? NUM_ANT : 32) * 32;
  localparam int NUM_SEG = LANE_W / SEG_W;
  localparam int SLOTS = 16;
  localparam int GRAM_W = 18;
  localparam int ZF_W = 48;
  localparam int ISNR_W = 24;
  localparam int COEF_W = 18;
  localparam int ROW_W = MAX_LAYERS * 2 * COEF_W;
  localparam int ZVEC_W = MAX_LAYERS * ZF_W;
  localparam int CYCLES = 20000;

  // Testbench state starts from its declared value at time 0
  /* verilator lint_off PROCASSINIT */
  bit clk = 0;
  always #1 clk = ~clk;
  bit rst_n = 0;

  logic h_wr_valid = 0, h_wr_bank = 0, h_wr_seg = 0;
  logic [3:0] h_wr_col = 0;
  logic [1023:0] h_wr_data = 0;
  logic hb_rd_en = 0, hb_rd_bank = 0;
  logic [3:0] hb_rd_col = 0;
  wire [LANE_W-1:0] hb_rd_data;
  logic gram_wr_en = 0, gram_rd_en = 0;
  logic [3:0] gram_wr_row = 0, gram_wr_col = 0, gram_rd_row = 0, gram_rd_col = 0;
  logic [2*GRAM_W-1:0] gram_wr_data = 0;
  wire  [2*GRAM_W-1:0] gram_rd_data;
  logic zf_wr_en = 0, zf_rd_en = 0;
  logic [3:0] zf_wr_slot = 0, zf_wr_pos = 0, zf_rd_slot = 0;
  logic [  ZF_W-1:0] zf_wr_data = 0;
  wire  [ZVEC_W-1:0] zf_rd_data;
  logic coef_wr_en = 0, coef_wr_set = 0, coef_rd_en = 0, coef_rd_set = 0;
  logic [3:0] coef_wr_row = 0, coef_rd_row = 0;
  logic [ROW_W-1:0] coef_wr_data = 0;
  wire  [ROW_W-1:0] coef_rd_data;
  logic stage_wr_en = 0, stage_wr_set = 0, stage_wr_zero = 0;
  logic [3:0] stage_wr_stage = 0, stage_wr_layer = 0;
  logic [1:0] stage_wr_qam = 0;
  logic [15:0] stage_wr_sinr = 0;
  logic [5:0] stage_wr_shift = 0;
  logic [ISNR_W-1:0] stage_wr_isnr = 0;
  logic stage_rd_set = 0, perm_rd_set = 0, soft_rd_set = 0;
  wire [MAX_LAYERS*4-1:0] stage_rd_layer;
  wire [MAX_LAYERS*2-1:0] stage_rd_qam;
  wire [MAX_LAYERS*16-1:0] stage_rd_sinr;
  wire [MAX_LAYERS*6-1:0] stage_rd_shift;
  wire [MAX_LAYERS-1:0] stage_rd_zero;
  wire [MAX_LAYERS*ISNR_W-1:0] stage_rd_isnr;
  wire [MAX_LAYERS*4-1:0] perm_rd_layer;
  wire [MAX_LAYERS*16-1:0] soft_rd_sinr;

  gsic_buf #(
      .NUM_ANT   (NUM_ANT),
      .MAX_LAYERS(MAX_LAYERS)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .h_wr_valid    (h_wr_valid),
      .h_wr_bank     (h_wr_bank),
      .h_wr_col      (h_wr_col),
      .h_wr_seg      (h_wr_seg),
      .h_wr_data     (h_wr_data),
      .hb_rd_en      (hb_rd_en),
      .hb_rd_bank    (hb_rd_bank),
      .hb_rd_col     (hb_rd_col),
      .hb_rd_data    (hb_rd_data),
      .gram_wr_en    (gram_wr_en),
      .gram_wr_row   (gram_wr_row),
      .gram_wr_col   (gram_wr_col),
      .gram_wr_data  (gram_wr_data),
      .gram_rd_en    (gram_rd_en),
      .gram_rd_row   (gram_rd_row),
      .gram_rd_col   (gram_rd_col),
      .gram_rd_data  (gram_rd_data),
      .zf_wr_en      (zf_wr_en),
      .zf_wr_slot    (zf_wr_slot),
      .zf_wr_pos     (zf_wr_pos),
      .zf_wr_data    (zf_wr_data),
      .zf_rd_en      (zf_rd_en),
      .zf_rd_slot    (zf_rd_slot),
      .zf_rd_data    (zf_rd_data),
      .coef_wr_en    (coef_wr_en),
      .coef_wr_set   (coef_wr_set),
      .coef_wr_row   (coef_wr_row),
      .coef_wr_data  (coef_wr_data),
      .stage_wr_en   (stage_wr_en),
      .stage_wr_set  (stage_wr_set),
      .stage_wr_stage(stage_wr_stage),
      .stage_wr_layer(stage_wr_layer),
      .stage_wr_qam  (stage_wr_qam),
      .stage_wr_sinr (stage_wr_sinr),
      .stage_wr_shift(stage_wr_shift),
      .stage_wr_zero (stage_wr_zero),
      .stage_wr_isnr (stage_wr_isnr),
      .coef_rd_en    (coef_rd_en),
      .coef_rd_set   (coef_rd_set),
      .coef_rd_row   (coef_rd_row),
      .coef_rd_data  (coef_rd_data),
      .stage_rd_set  (stage_rd_set),
      .stage_rd_layer(stage_rd_layer),
      .stage_rd_qam  (stage_rd_qam),
      .stage_rd_sinr (stage_rd_sinr),
      .stage_rd_shift(stage_rd_shift),
      .stage_rd_zero (stage_rd_zero),
      .stage_rd_isnr (stage_rd_isnr),
      .perm_rd_set   (perm_rd_set),
      .perm_rd_layer (perm_rd_layer),
      .soft_rd_set   (soft_rd_set),
      .soft_rd_sinr  (soft_rd_sinr)
  );

  // Reference stores, all filled before the random traffic
  logic [LANE_W-1:0] h_ref[2][MAX_LAYERS];
  logic [2*GRAM_W-1:0] gram_ref[MAX_LAYERS][MAX_LAYERS];
  logic [ZF_W-1:0] z_ref[SLOTS][MAX_LAYERS];
  logic [ROW_W-1:0] coef_ref[2][MAX_LAYERS];
  logic [3:0] layer_ref[2][MAX_LAYERS];
  logic [1:0] qam_ref[2][MAX_LAYERS];
  logic [15:0] sinr_ref[2][MAX_LAYERS];
  logic [5:0] shift_ref[2][MAX_LAYERS];
  logic zero_ref[2][MAX_LAYERS];
  logic [ISNR_W-1:0] isnr_ref[2][MAX_LAYERS];

  // Expected read data, captured when the read is issued
  logic [LANE_W-1:0] h_want;
  logic [2*GRAM_W-1:0] gram_want;
  logic [ZVEC_W-1:0] z_want;
  logic [ROW_W-1:0] coef_want;
  bit h_check = 0, gram_check = 0, z_check = 0, coef_check = 0;
  int reads = 0;
  int stage_reads = 0;

  task automatic fail(string msg);
    $display("FAIL %s: %s", NAME, msg);
    $fatal(1);
  endtask

  function automatic logic [1023:0] rand_beat();
    logic [1023:0] v;
    for (int w = 0; w < 32; w++) v[w*32+:32] = $urandom;
    return v;
  endfunction

  // A fill group word: ztilde' and x6, every bit random
  function automatic logic [ZF_W-1:0] rand_zword();
    return {16'($urandom), $urandom};
  endfunction

  function automatic logic [ROW_W-1:0] rand_row();
    logic [ROW_W-1:0] v;
    for (int w = 0; w < ROW_W; w += 32) v[w+:32] = $urandom;
    return v;
  endfunction

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1;
    // Inputs change and outputs are checked on the falling edge
    @(negedge clk);
    // Fill every entry once, so that every later read has a known answer.
    // Each store takes one entry a cycle, all stores in parallel.
    for (int n = 0; n < SLOTS * MAX_LAYERS; n++) begin
      automatic logic [1023:0] beat = rand_beat();
      automatic logic [ROW_W-1:0] crow = rand_row();
      automatic logic [2*GRAM_W-1:0] gword = 36'($urandom) ^ (36'($urandom) << 18);
      automatic logic [ZF_W-1:0] zword = rand_zword();
      // Indices are kept as int and used through their low bits
      /* verilator lint_off UNUSEDSIGNAL */
      automatic int seg = n % NUM_SEG;
      automatic int col = (n / NUM_SEG) % MAX_LAYERS;
      automatic int bank = n / (NUM_SEG * MAX_LAYERS);
      automatic int row = n % MAX_LAYERS;
      automatic int high = (n / MAX_LAYERS) % MAX_LAYERS;
      automatic int set = n / MAX_LAYERS;
      /* verilator lint_on UNUSEDSIGNAL */
      automatic bit h_fill = n < 2 * NUM_SEG * MAX_LAYERS;
      automatic bit set_fill = n < 2 * MAX_LAYERS;
      h_wr_valid <= h_fill;
      h_wr_bank  <= bank[0];
      h_wr_col   <= col[3:0];
      h_wr_seg   <= seg[0];
      h_wr_data  <= beat;
      if (h_fill) h_ref[bank][col][seg*SEG_W+:SEG_W] = beat[SEG_W-1:0];
      gram_wr_en   <= (row <= high) && (n < MAX_LAYERS * MAX_LAYERS);
      gram_wr_row  <= row[3:0];
      gram_wr_col  <= high[3:0];
      gram_wr_data <= gword;
      if ((row <= high) && (n < MAX_LAYERS * MAX_LAYERS)) gram_ref[row][high] = gword;
      zf_wr_en   <= 1;
      zf_wr_slot <= set[3:0];
      zf_wr_pos  <= row[3:0];
      zf_wr_data <= zword;
      z_ref[set][row] = zword;
      coef_wr_en   <= set_fill;
      coef_wr_set  <= set[0];
      coef_wr_row  <= row[3:0];
      coef_wr_data <= crow;
      if (set_fill) coef_ref[set][row] = crow;
      stage_wr_en <= set_fill;
      stage_wr_set <= set[0];
      stage_wr_stage <= row[3:0];
      stage_wr_layer <= row[3:0];
      stage_wr_qam <= 2'(n);
      stage_wr_sinr <= 16'(n * 77);
      stage_wr_shift <= 6'(n);
      stage_wr_zero <= n[2];
      stage_wr_isnr <= ISNR_W'(n * 1021 + 131000);
      if (set_fill) begin
        layer_ref[set][row] = row[3:0];
        qam_ref[set][row]   = 2'(n);
        sinr_ref[set][row]  = 16'(n * 77);
        shift_ref[set][row] = 6'(n);
        zero_ref[set][row]  = n[2];
        isnr_ref[set][row]  = ISNR_W'(n * 1021 + 131000);
      end
      @(negedge clk);
    end
    h_wr_valid <= 0;
    gram_wr_en <= 0;
    zf_wr_en <= 0;
    coef_wr_en <= 0;
    stage_wr_en <= 0;
    @(negedge clk);
    for (int cyc = 0; cyc < CYCLES; cyc++) begin
      bit hw, hr, gw, gr, zw, zr, cw, cr, sw;
      // Draws are kept as int and used through their low bits
      /* verilator lint_off UNUSEDSIGNAL */
      int b, c, r, row, col, slot, pos, set, rset;
      // Check the reads issued in the last cycle
      if (h_check && hb_rd_data !== h_want) fail($sformatf("H bank read, cycle %0d", cyc));
      if (gram_check && gram_rd_data !== gram_want) fail($sformatf("Gram read, cycle %0d", cyc));
      if (z_check && zf_rd_data !== z_want) fail($sformatf("z slot read, cycle %0d", cyc));
      if (coef_check && coef_rd_data !== coef_want)
        fail($sformatf("coefficient read, cycle %0d", cyc));
      for (int s = 0; s < MAX_LAYERS; s++) begin
        if (stage_rd_layer[s*4+:4] !== layer_ref[stage_rd_set][s] ||
            stage_rd_qam[s*2+:2] !== qam_ref[stage_rd_set][s] ||
            stage_rd_sinr[s*16+:16] !== sinr_ref[stage_rd_set][s] ||
            stage_rd_shift[s*6+:6] !== shift_ref[stage_rd_set][s] ||
            stage_rd_zero[s] !== zero_ref[stage_rd_set][s] ||
            stage_rd_isnr[s*ISNR_W+:ISNR_W] !== isnr_ref[stage_rd_set][s] ||
            perm_rd_layer[s*4+:4] !== layer_ref[perm_rd_set][s])
          fail($sformatf("stage scalars of stage %0d, cycle %0d", s, cyc));
        if (soft_rd_sinr[s*16+:16] !== sinr_ref[soft_rd_set][s])
          fail($sformatf("LSINR of stage %0d on the soft port, cycle %0d", s, cyc));
      end
      stage_reads++;
      h_check = 0;
      gram_check = 0;
      z_check = 0;
      coef_check = 0;

      // H banks: a write and a read in one cycle only on different banks
      b = $urandom_range(1);
      hw = $urandom_range(2) == 0;
      hr = $urandom_range(2) == 0;
      h_wr_valid <= hw;
      hb_rd_en   <= hr;
      if (hw) begin
        automatic logic [1023:0] beat = rand_beat();
        automatic int seg = cyc % NUM_SEG;
        c = $urandom_range(MAX_LAYERS - 1);
        h_wr_bank <= b[0];
        h_wr_col  <= c[3:0];
        h_wr_seg  <= seg[0];
        h_wr_data <= beat;
        h_ref[b][c][seg*SEG_W+:SEG_W] = beat[SEG_W-1:0];
      end
      if (hr) begin
        r = $urandom_range(MAX_LAYERS - 1);
        hb_rd_bank <= hw ? !b[0] : b[0];
        hb_rd_col  <= r[3:0];
        h_want  = h_ref[hw?1-b : b][r];
        h_check = 1;
        reads++;
      end

      // Gram store (1R1W): a read of the entry written in the same cycle
      // returns the old word
      gr = 1'($urandom_range(1));
      gw = 1'($urandom_range(1));
      gram_rd_en <= gr;
      gram_wr_en <= gw;
      if (gr) begin
        col = $urandom_range(MAX_LAYERS - 1);
        row = $urandom_range(col);
        gram_rd_row <= row[3:0];
        gram_rd_col <= col[3:0];
        gram_want  = gram_ref[row][col];
        gram_check = 1;
      end
      if (gw) begin
        automatic logic [2*GRAM_W-1:0] word = 36'($urandom) ^ (36'($urandom) << 18);
        col = $urandom_range(MAX_LAYERS - 1);
        row = $urandom_range(col);
        gram_wr_row  <= row[3:0];
        gram_wr_col  <= col[3:0];
        gram_wr_data <= word;
        gram_ref[row][col] = word;
      end

      // z fill group: one position written, a whole slot read, never the
      // same slot in one cycle
      zr   = 1'($urandom_range(1));
      zw   = 1'($urandom_range(1));
      slot = $urandom_range(SLOTS - 1);
      zf_rd_en <= zr;
      zf_wr_en <= zw;
      if (zr) begin
        zf_rd_slot <= slot[3:0];
        for (int p = 0; p < MAX_LAYERS; p++) z_want[p*ZF_W+:ZF_W] = z_ref[slot][p];
        z_check = 1;
      end
      if (zw) begin
        automatic logic [ZF_W-1:0] word = rand_zword();
        automatic int wslot = zr ? (slot + 1 + $urandom_range(SLOTS - 2)) % SLOTS : slot;
        pos = $urandom_range(MAX_LAYERS - 1);
        zf_wr_slot <= wslot[3:0];
        zf_wr_pos  <= pos[3:0];
        zf_wr_data <= word;
        z_ref[wslot][pos] = word;
      end

      // Coefficient sets: single-port, so a write and a read on one set
      // never meet
      set = $urandom_range(1);
      cw  = $urandom_range(2) == 0;
      cr  = 1'($urandom_range(1));
      coef_wr_en <= cw;
      coef_rd_en <= cr;
      if (cw) begin
        automatic logic [ROW_W-1:0] word = rand_row();
        row = $urandom_range(MAX_LAYERS - 1);
        coef_wr_set  <= set[0];
        coef_wr_row  <= row[3:0];
        coef_wr_data <= word;
        coef_ref[set][row] = word;
      end
      if (cr) begin
        rset = cw ? 1 - set : $urandom_range(1);
        row  = $urandom_range(MAX_LAYERS - 1);
        coef_rd_set <= rset[0];
        coef_rd_row <= row[3:0];
        coef_want  = coef_ref[rset][row];
        coef_check = 1;
        reads++;
      end

      // Stage scalars, read straight from flops
      sw = 1'($urandom_range(1));
      stage_wr_en <= sw;
      if (sw) begin
        automatic int st = $urandom_range(MAX_LAYERS - 1);
        automatic int ws = $urandom_range(1);
        /* verilator lint_on UNUSEDSIGNAL */
        automatic logic [3:0] layer = 4'($urandom);
        automatic logic [1:0] qam = 2'($urandom);
        automatic logic [15:0] sinr = 16'($urandom);
        automatic logic [5:0] shift = 6'($urandom);
        automatic logic zero = 1'($urandom);
        automatic logic [ISNR_W-1:0] isnr = ISNR_W'($urandom);
        stage_wr_set   <= ws[0];
        stage_wr_stage <= st[3:0];
        stage_wr_layer <= layer;
        stage_wr_qam   <= qam;
        stage_wr_sinr  <= sinr;
        stage_wr_shift <= shift;
        stage_wr_zero  <= zero;
        stage_wr_isnr  <= isnr;
        layer_ref[ws][st] = layer;
        qam_ref[ws][st]   = qam;
        sinr_ref[ws][st]  = sinr;
        shift_ref[ws][st] = shift;
        zero_ref[ws][st]  = zero;
        isnr_ref[ws][st]  = isnr;
      end
      stage_rd_set <= 1'($urandom);
      perm_rd_set  <= 1'($urandom);
      soft_rd_set  <= 1'($urandom);
      @(negedge clk);
    end
    $display("tb_buf: %0d cycles of random traffic, %0d reads checked, %0d stage reads", CYCLES,
             reads, stage_reads);
    $display("PASS %s", NAME);
    $finish;
  end

endmodule
