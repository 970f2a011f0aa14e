// Coefficient fetch for the stage loop. It accepts detection groups, reads
// each stage's filter row and Gram column from the coefficient set one row per
// cycle and parks them, with the stage scalars, in a two-entry queue ahead of
// the loop. After a group that is not the last of its PRB we fetch stage 0 of
// the same set ahead of time, so that the next group can start right away.
module gsic_sic_fetch #(
    parameter MAX_LAYERS = 16
) (
    clk,
    rst_n,
    flush,
    cfg_sic,
    cfg_layers,
    grp_valid,
    grp_ready,
    grp_count,
    grp_set,
    grp_prb_last,
    coef_rd_en,
    coef_rd_set,
    coef_rd_row,
    coef_rd_data,
    stage_rd_set,
    stage_rd_layer,
    stage_rd_qam,
    stage_rd_sinr,
    stage_rd_zero,
    stage_rd_shift,
    stage_rd_isnr,
    set_release,
    set_release_set,
    head_launch_ok,
    head_stage,
    head_count,
    head_layer,
    head_qam,
    head_sinr,
    head_zero,
    head_shift,
    head_isnr,
    head_frow,
    gcol_data,
    frow_pop,
    gcol_pop
);

  // Each unit uses only part of the shared header
  /* verilator lint_off UNUSEDPARAM */
  `include "gsic_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CPX_COEF_W = 2 * COEF_W;
  localparam COEF_ROW_W = MAX_LAYERS * CPX_COEF_W;
  localparam ENTRIES = 2;
  // The column select works in groups of four lanes
  localparam SEL_GROUPS = MAX_LAYERS / 4;
  localparam SEL_GROUP_W = (SEL_GROUPS > 1) ? $clog2(SEL_GROUPS) : 1;
  // The launch may go ahead while the rows of the Gram column are still being
  // read, as long as the last one lands before the loop's cancel stage needs it
  localparam [LAYER_W-1:0] LAUNCH_ROWS_LEFT = 5'd6;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire cfg_sic;
  input wire [LAYER_W-1:0] cfg_layers;

  input wire grp_valid;
  output wire grp_ready;
  input wire [SLOT_W:0] grp_count;
  input wire grp_set;
  input wire grp_prb_last;

  output wire coef_rd_en;
  output wire coef_rd_set;
  output wire [LAYER_IDX_W-1:0] coef_rd_row;
  input wire [COEF_ROW_W-1:0] coef_rd_data;

  output wire stage_rd_set;
  input wire [MAX_LAYERS*LAYER_IDX_W-1:0] stage_rd_layer;
  input wire [MAX_LAYERS*QAM_W-1:0] stage_rd_qam;
  input wire [MAX_LAYERS*SINR_W-1:0] stage_rd_sinr;
  input wire [MAX_LAYERS-1:0] stage_rd_zero;
  input wire [MAX_LAYERS*EST_SHIFT_W-1:0] stage_rd_shift;
  input wire [MAX_LAYERS*ISNR_W-1:0] stage_rd_isnr;

  output wire set_release;
  output wire set_release_set;

  output wire head_launch_ok;
  output wire [LAYER_IDX_W-1:0] head_stage;
  output wire [SLOT_W:0] head_count;
  output wire [LAYER_IDX_W-1:0] head_layer;
  output wire [QAM_W-1:0] head_qam;
  output wire [SINR_W-1:0] head_sinr;
  output wire head_zero;
  output wire [EST_SHIFT_W-1:0] head_shift;
  output wire [ISNR_W-1:0] head_isnr;
  output wire [COEF_ROW_W-1:0] head_frow;
  output wire [COEF_ROW_W-1:0] gcol_data;

  input wire frow_pop;
  input wire gcol_pop;

  // Group being fetched
  reg fg_valid_reg;
  reg fg_spec_reg;
  reg fg_set_reg;
  reg [SLOT_W:0] fg_count_reg;
  reg fg_last_reg;
  reg spec_issued_reg;
  reg spec_alloc_reg;
  reg spec_idx_reg;

  // Row issue
  reg f_mid_reg;
  reg f_cur_spec_reg;
  reg f_set_reg;
  reg [LAYER_IDX_W-1:0] f_stage_reg;
  reg [LAYER_IDX_W-1:0] f_row_reg;
  reg wr_ptr_reg;
  reg frow_ptr_reg;
  reg gcol_ptr_reg;

  // Entry flags
  reg [ENTRIES-1:0] ent_alloc_reg;
  reg [ENTRIES-1:0] ent_spec_reg;
  reg [ENTRIES-1:0] ent_issued_reg;
  reg [ENTRIES-1:0] ent_frow_ok_reg;

  // Entry contents
  reg [LAYER_IDX_W-1:0] ent_stage_reg[0:ENTRIES-1];
  reg [SLOT_W:0] ent_count_reg[0:ENTRIES-1];
  reg [LAYER_IDX_W-1:0] ent_layer_reg[0:ENTRIES-1];
  reg [QAM_W-1:0] ent_qam_reg[0:ENTRIES-1];
  reg [SINR_W-1:0] ent_sinr_reg[0:ENTRIES-1];
  reg ent_zero_reg[0:ENTRIES-1];
  reg [EST_SHIFT_W-1:0] ent_shift_reg[0:ENTRIES-1];
  reg [ISNR_W-1:0] ent_isnr_reg[0:ENTRIES-1];
  reg [COEF_ROW_W-1:0] ent_frow_reg[0:ENTRIES-1];
  reg [COEF_ROW_W-1:0] ent_gcol_reg[0:ENTRIES-1];

  // Landing pipeline: rd is the read cycle, sel the column select
  reg rd_valid_reg;
  reg rd_idx_reg;
  reg rd_first_reg;
  reg [LAYER_IDX_W-1:0] rd_row_reg;
  reg [LAYER_IDX_W-1:0] rd_stage_reg;
  reg sel_valid_reg;
  reg sel_idx_reg;
  reg sel_first_reg;
  reg [LAYER_IDX_W-1:0] sel_row_reg;
  reg [SEL_GROUP_W-1:0] sel_group_reg;
  reg [CPX_COEF_W-1:0] sel_part_reg[0:SEL_GROUPS-1];

  reg release_reg;
  reg release_set_reg;

  wire [LAYER_IDX_W-1:0] last_stage = cfg_layers[LAYER_IDX_W-1:0] - 1'b1;

  // Group intake
  wire accept = grp_valid && grp_ready;
  // The group after one that is not its PRB's last belongs to the same PRB,
  // so a speculative stage 0 is always the one the group needs
  wire match = accept && fg_spec_reg;

  assign grp_ready = rst_n && !flush && !fg_valid_reg;

  // Row issue
  wire fetch_want = fg_valid_reg || (fg_spec_reg && !spec_issued_reg);
  wire start = !f_mid_reg && fetch_want && !ent_alloc_reg[wr_ptr_reg] && !flush;
  wire issue = start || (f_mid_reg && !flush);
  wire [LAYER_IDX_W-1:0] row = start ? f_stage_reg : f_row_reg;
  wire last_read = !cfg_sic || (row == last_stage);
  wire entry_spec = start ? !fg_valid_reg : f_cur_spec_reg;
  wire entry_end = issue && last_read;
  wire group_end = entry_end && !entry_spec && (f_stage_reg == last_stage);
  wire spec_done_now = spec_issued_reg || (entry_end && entry_spec);
  wire adopt_end = match && spec_done_now && (last_stage == {LAYER_IDX_W{1'b0}});

  assign coef_rd_en   = issue;
  assign coef_rd_set  = start ? fg_set_reg : f_set_reg;
  assign coef_rd_row  = row;
  assign stage_rd_set = fg_set_reg;

  // Stage scalars of the stage being started
  reg [LAYER_IDX_W-1:0] start_layer;
  reg [QAM_W-1:0] start_qam;
  reg [SINR_W-1:0] start_sinr;
  reg start_zero;
  reg [EST_SHIFT_W-1:0] start_shift;
  reg [ISNR_W-1:0] start_isnr;
  integer pick;

  always @* begin
    start_layer = {LAYER_IDX_W{1'b0}};
    start_qam   = {QAM_W{1'b0}};
    start_sinr  = {SINR_W{1'b0}};
    start_zero  = 1'b0;
    start_shift = {EST_SHIFT_W{1'b0}};
    start_isnr  = {ISNR_W{1'b0}};
    for (pick = 0; pick < MAX_LAYERS; pick = pick + 1) begin
      if (f_stage_reg == pick[LAYER_IDX_W-1:0]) begin
        start_layer = stage_rd_layer[pick*LAYER_IDX_W+:LAYER_IDX_W];
        start_qam   = stage_rd_qam[pick*QAM_W+:QAM_W];
        start_sinr  = stage_rd_sinr[pick*SINR_W+:SINR_W];
        start_zero  = stage_rd_zero[pick];
        start_shift = stage_rd_shift[pick*EST_SHIFT_W+:EST_SHIFT_W];
        start_isnr  = stage_rd_isnr[pick*ISNR_W+:ISNR_W];
      end
    end
  end

  // Fetch state
  reg fg_valid_next;
  reg fg_spec_next;
  reg spec_issued_next;
  reg [LAYER_IDX_W-1:0] f_stage_next;

  always @* begin
    fg_valid_next    = fg_valid_reg;
    fg_spec_next     = fg_spec_reg;
    spec_issued_next = spec_issued_reg;
    f_stage_next     = f_stage_reg;

    if (entry_end && entry_spec) begin
      spec_issued_next = 1'b1;
    end

    if (group_end) begin
      fg_valid_next    = 1'b0;
      fg_spec_next     = !fg_last_reg;
      spec_issued_next = 1'b0;
      f_stage_next     = {LAYER_IDX_W{1'b0}};
    end else if (entry_end && !entry_spec) begin
      f_stage_next = f_stage_reg + 1'b1;
    end

    if (accept) begin
      fg_valid_next    = 1'b1;
      fg_spec_next     = 1'b0;
      spec_issued_next = 1'b0;
      f_stage_next     = {LAYER_IDX_W{1'b0}};
      if (match && spec_done_now) begin
        // Stage 0 is already read for this group
        if (adopt_end) begin
          fg_valid_next = 1'b0;
          fg_spec_next  = !grp_prb_last;
        end else begin
          f_stage_next = {{(LAYER_IDX_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fg_valid_reg    <= 1'b0;
      fg_spec_reg     <= 1'b0;
      spec_issued_reg <= 1'b0;
      spec_alloc_reg  <= 1'b0;
      f_mid_reg       <= 1'b0;
      f_cur_spec_reg  <= 1'b0;
      f_stage_reg     <= {LAYER_IDX_W{1'b0}};
      wr_ptr_reg      <= 1'b0;
    end else begin
      fg_valid_reg    <= fg_valid_next;
      fg_spec_reg     <= fg_spec_next;
      spec_issued_reg <= spec_issued_next;
      f_stage_reg     <= f_stage_next;

      if (issue) begin
        f_mid_reg <= !last_read;
        if (last_read) begin
          wr_ptr_reg <= wr_ptr_reg + 1'b1;
        end
      end

      if (start) begin
        f_cur_spec_reg <= entry_spec;
      end
      if (match) begin
        f_cur_spec_reg <= 1'b0;
      end

      if (start && entry_spec) begin
        spec_alloc_reg <= 1'b1;
      end
      if (accept) begin
        spec_alloc_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      fg_set_reg   <= grp_set;
      fg_count_reg <= grp_count;
      fg_last_reg  <= grp_prb_last;
    end
    if (issue) begin
      f_row_reg <= row + 1'b1;
    end
    if (start) begin
      f_set_reg <= fg_set_reg;
    end
    if (start && entry_spec) begin
      spec_idx_reg <= wr_ptr_reg;
    end
  end

  // The speculative entry is either being started now or already allocated
  wire spec_entry_live = spec_alloc_reg || (start && entry_spec);
  wire spec_entry_idx = spec_alloc_reg ? spec_idx_reg : wr_ptr_reg;

  // Entry flags
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_entry
      localparam INDEX = entry;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          ent_alloc_reg[entry]   <= 1'b0;
          ent_spec_reg[entry]    <= 1'b0;
          ent_issued_reg[entry]  <= 1'b0;
          ent_frow_ok_reg[entry] <= 1'b0;
        end else begin
          if (start && (wr_ptr_reg == INDEX[0])) begin
            ent_alloc_reg[entry]   <= 1'b1;
            ent_spec_reg[entry]    <= entry_spec;
            ent_issued_reg[entry]  <= 1'b0;
            ent_frow_ok_reg[entry] <= 1'b0;
          end
          if (entry_end && (wr_ptr_reg == INDEX[0])) begin
            ent_issued_reg[entry] <= 1'b1;
          end
          if (rd_valid_reg && rd_first_reg && (rd_idx_reg == INDEX[0])) begin
            ent_frow_ok_reg[entry] <= 1'b1;
          end
          if (match && spec_entry_live && (spec_entry_idx == INDEX[0])) begin
            ent_spec_reg[entry] <= 1'b0;
          end
          if (gcol_pop && (gcol_ptr_reg == INDEX[0])) begin
            ent_alloc_reg[entry] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      frow_ptr_reg <= 1'b0;
      gcol_ptr_reg <= 1'b0;
    end else begin
      if (frow_pop) begin
        frow_ptr_reg <= frow_ptr_reg + 1'b1;
      end
      if (gcol_pop) begin
        gcol_ptr_reg <= gcol_ptr_reg + 1'b1;
      end
    end
  end

  // Entry scalars, written when the stage starts
  always @(posedge clk) begin
    if (start) begin
      ent_stage_reg[wr_ptr_reg] <= f_stage_reg;
      ent_count_reg[wr_ptr_reg] <= fg_count_reg;
      ent_layer_reg[wr_ptr_reg] <= start_layer;
      ent_qam_reg[wr_ptr_reg]   <= start_qam;
      ent_sinr_reg[wr_ptr_reg]  <= start_sinr;
      ent_zero_reg[wr_ptr_reg]  <= start_zero;
      ent_shift_reg[wr_ptr_reg] <= start_shift;
      ent_isnr_reg[wr_ptr_reg]  <= start_isnr;
    end
    if (match && spec_entry_live) begin
      ent_count_reg[spec_entry_idx] <= grp_count;
    end
  end

  // Read tags
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_valid_reg  <= 1'b0;
      sel_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg  <= issue;
      sel_valid_reg <= rd_valid_reg;
    end
  end

  always @(posedge clk) begin
    rd_idx_reg    <= wr_ptr_reg;
    rd_first_reg  <= start;
    rd_row_reg    <= row;
    rd_stage_reg  <= start ? f_stage_reg : ent_stage_reg[wr_ptr_reg];
    sel_idx_reg   <= rd_idx_reg;
    sel_first_reg <= rd_first_reg;
    sel_row_reg   <= rd_row_reg;
    sel_group_reg <= rd_stage_reg[2+:SEL_GROUP_W];
  end

  // Filter row: keep positions stage..L-1 in SIC and 0..L-1 in MMSE
  reg [COEF_ROW_W-1:0] frow_masked;
  integer lane;
  always @* begin
    for (lane = 0; lane < MAX_LAYERS; lane = lane + 1) begin
      if ((lane < cfg_layers) && (!cfg_sic || (lane >= rd_stage_reg))) begin
        frow_masked[lane*CPX_COEF_W+:CPX_COEF_W] = coef_rd_data[lane*CPX_COEF_W+:CPX_COEF_W];
      end else begin
        frow_masked[lane*CPX_COEF_W+:CPX_COEF_W] = {CPX_COEF_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (rd_valid_reg && rd_first_reg) begin
      ent_frow_reg[rd_idx_reg] <= frow_masked;
    end
  end

  // Gram column entry, position stage of row j, selected in two 4-way steps
  genvar group;
  generate
    for (group = 0; group < SEL_GROUPS; group = group + 1) begin : g_sel
      localparam LO = 4 * group * CPX_COEF_W;

      always @(posedge clk) begin
        case (rd_stage_reg[1:0])
          2'd0: sel_part_reg[group] <= coef_rd_data[LO+:CPX_COEF_W];
          2'd1: sel_part_reg[group] <= coef_rd_data[LO+CPX_COEF_W+:CPX_COEF_W];
          2'd2: sel_part_reg[group] <= coef_rd_data[LO+2*CPX_COEF_W+:CPX_COEF_W];
          default: sel_part_reg[group] <= coef_rd_data[LO+3*CPX_COEF_W+:CPX_COEF_W];
        endcase
      end
    end
  endgenerate

  wire [CPX_COEF_W-1:0] sel_entry = sel_part_reg[sel_group_reg];

  integer gcol_lane;
  always @(posedge clk) begin
    for (gcol_lane = 0; gcol_lane < MAX_LAYERS; gcol_lane = gcol_lane + 1) begin
      if (sel_valid_reg && !sel_first_reg && (sel_row_reg == gcol_lane[LAYER_IDX_W-1:0])) begin
        ent_gcol_reg[sel_idx_reg][gcol_lane*CPX_COEF_W+:CPX_COEF_W] <= sel_entry;
      end
    end
  end

  // Set release, one cycle after the last read of the PRB's last group or
  // after a speculative stage 0 is adopted by a one-stage last group
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      release_reg <= 1'b0;
    end else begin
      release_reg <= (group_end && fg_last_reg) || (adopt_end && grp_prb_last);
    end
  end

  always @(posedge clk) begin
    release_set_reg <= fg_set_reg;
  end

  assign set_release = release_reg && rst_n && !flush;
  assign set_release_set = release_set_reg;

  // Head entry towards the loop
  wire head = frow_ptr_reg;
  wire filling_head = f_mid_reg && (wr_ptr_reg == head);
  wire [LAYER_W-1:0] rows_left = cfg_layers - {1'b0, f_row_reg};

  // A speculative head entry may start in the cycle its group is accepted
  wire head_adopt = ent_spec_reg[head] && match;

  assign head_launch_ok = ent_alloc_reg[head] && ent_frow_ok_reg[head] && (!ent_spec_reg[head] || head_adopt) &&
                          (ent_issued_reg[head] || (filling_head && (rows_left <= LAUNCH_ROWS_LEFT)));
  assign head_stage = ent_stage_reg[head];
  assign head_count = head_adopt ? grp_count : ent_count_reg[head];
  assign head_layer = ent_layer_reg[head];
  assign head_qam = ent_qam_reg[head];
  assign head_sinr = ent_sinr_reg[head];
  assign head_zero = ent_zero_reg[head];
  assign head_shift = ent_shift_reg[head];
  assign head_isnr = ent_isnr_reg[head];
  assign head_frow = ent_frow_reg[head];
  assign gcol_data = ent_gcol_reg[gcol_ptr_reg];

endmodule
