// Lines held by the recall engine, its claims and their hand-off to the tracker
module rpf_rcl_lines
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_rcl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // line reserved with a message
    input logic i_reserve_valid,
    input line_id_t i_reserve_line,
    input rcl_id_t i_reserve_entry,
    input gidx_t i_reserve_gidx,
    input granule_t i_reserve_granule,
    // slice answer
    input logic i_answer_valid,
    input rcl_id_t i_answer_entry,
    input gidx_t i_answer_gidx,
    input logic i_answer_dirty,  // dirty data kept, else line freed
    // outcome ops
    input rcl_id_t [NUM_DIR_SLICES-1:0] i_outcome_entry,
    input gidx_t [NUM_DIR_SLICES-1:0] i_outcome_gidx,
    output line_id_t [NUM_DIR_SLICES-1:0] o_outcome_line,
    // commands from P3
    input rcl_id_t [NUM_DIR_SLICES-1:0] i_cmd_entry,
    input gidx_t [NUM_DIR_SLICES-1:0] i_cmd_gidx,
    input granule_t [NUM_DIR_SLICES-1:0] i_cmd_granule,
    input logic [NUM_DIR_SLICES-1:0] i_claim_valid,
    input logic [NUM_DIR_SLICES-1:0] i_taken_valid,
    input logic [NUM_DIR_SLICES-1:0] i_release_valid,
    // data no longer wanted, from registers
    input logic [NUM_DIR_SLICES:0] i_drop_valid,
    input rcl_id_t [NUM_DIR_SLICES:0] i_drop_entry,
    input gidx_t [NUM_DIR_SLICES:0] i_drop_gidx,
    // directory lookups at P2
    input granule_t [NUM_DIR_SLICES-1:0] i_cam_granule,
    output logic [NUM_DIR_SLICES-1:0] o_cam_claimed,
    output logic [NUM_DIR_SLICES-1:0] o_cam_leaving,
    output line_id_t [NUM_DIR_SLICES-1:0] o_cam_line,
    output logic [NUM_DIR_SLICES-1:0] o_cam_orphan,
    // crossbar lookup by message id
    input snp_msg_id_t i_line_lookup_id,
    output line_id_t o_line_lookup_line,
    // claims to the tracker
    output logic o_wb_valid,
    input logic i_wb_ready,
    output rcl_wb_t o_wb,
    // line buffer
    output logic o_lb_free_valid,
    output line_id_t o_lb_free_line,
    // held lines per entry, for the release check
    output logic [NUM_RECALL-1:0] o_entry_holds,
    // reserved line of a timed-out message, poisoned data written
    input logic i_poison_valid,
    input line_id_t i_poison_line,
    input logic i_poison_keep
);

  localparam int unsigned L = NUM_LINES;
  localparam int unsigned D = NUM_DIR_SLICES;

  // TABLE
  line_state_e         state_r                                              [L];
  line_state_e         state_nxt                                            [L];
  logic        [L-1:0] live_r;  // owned by a recall entry still in progress
  logic        [L-1:0] live_nxt;
  rcl_id_t             entry_r                                              [L];
  gidx_t               gidx_r                                               [L];
  granule_t            granule_r                                            [L];

  function automatic logic owned(line_id_t line, rcl_id_t entry, gidx_t gidx);
    return live_r[line] && (entry_r[line] == entry) && (gidx_r[line] == gidx);
  endfunction

  // LOOKUPS BY OWNER
  logic     [L-1:0] answer_vec;
  logic     [L-1:0] lookup_vec;
  logic     [L-1:0] data_vec    [  D];
  logic     [L-1:0] drop_vec    [D+1];
  logic     [L-1:0] outcome_vec [  D];
  line_id_t         lookup_line;
  logic             lookup_found;
  line_id_t         outcome_line[  D];

  always_comb begin
    for (int unsigned l = 0; l < L; l++) begin
      answer_vec[l] = i_answer_valid && owned(LINE_ID_W'(l), i_answer_entry, i_answer_gidx) &&
          (state_r[l] == LN_WAIT);
      lookup_vec[l] = msg_is_recall(i_line_lookup_id) &&
          owned(LINE_ID_W'(l), i_line_lookup_id[GIDX_W+:RCL_ID_W], i_line_lookup_id[GIDX_W-1:0]) &&
          ((state_r[l] == LN_WAIT) || (state_r[l] == LN_DATA));
      for (int unsigned d = 0; d < D; d++) begin
        data_vec[d][l] = owned(LINE_ID_W'(l), i_cmd_entry[d], i_cmd_gidx[d]) &&
            (state_r[l] == LN_DATA);
        outcome_vec[d][l] = owned(LINE_ID_W'(l), i_outcome_entry[d], i_outcome_gidx[d]) &&
            (state_r[l] == LN_DATA);
      end
      for (int unsigned k = 0; k <= D; k++) begin
        drop_vec[k][l] = i_drop_valid[k] && owned(LINE_ID_W'(l), i_drop_entry[k], i_drop_gidx[k]) &&
            (state_r[l] == LN_DATA);
      end
    end
  end

  rpf_pick_first #(
      .N(L)
  ) u_pick_lookup (
      .i_vec  (lookup_vec),
      .o_idx  (lookup_line),
      .o_valid(lookup_found)
  );

  // A dirty answer without a reserved line is reported when the answer arrives, and its beats are
  // dropped at the port.
  assign o_line_lookup_line = lookup_found ? lookup_line : NO_LINE;

  for (genvar d = 0; d < D; d++) begin : g_owner
    rpf_pick_first #(
        .N(L)
    ) u_pick_outcome (
        .i_vec  (outcome_vec[d]),
        .o_idx  (outcome_line[d]),
        /* verilator lint_off PINCONNECTEMPTY */
        // A clean outcome has no line, and the line field is then ignored.
        .o_valid()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign o_outcome_line[d] = outcome_line[d];
  end

  // CLAIM LOOKUP BY GRANULE
  // At most one line holds a claim on a granule, so the line number is an OR of the matches. A
  // claim on its way to the tracker gives its line too, for the fence stamp of a writeback that
  // finds it.
  logic [L-1:0] is_claim;
  logic [L-1:0] is_leaving;
  logic [L-1:0] cam_match  [D];
  logic [L-1:0] cam_claim  [D];
  logic [L-1:0] cam_leave  [D];

  always_comb begin
    for (int unsigned l = 0; l < L; l++) begin
      is_claim[l]   = (state_r[l] == LN_CLAIM);
      is_leaving[l] = (state_r[l] == LN_ARM) || (state_r[l] == LN_OFFER);
    end
  end

  for (genvar d = 0; d < D; d++) begin : g_cam
    always_comb begin
      line_id_t line;
      line = '0;
      for (int unsigned l = 0; l < L; l++) begin
        cam_match[d][l] = (granule_r[l] == i_cam_granule[d]);
        cam_claim[d][l] = cam_match[d][l] && is_claim[l];
        cam_leave[d][l] = cam_match[d][l] && is_leaving[l];
        if (cam_claim[d][l] || cam_leave[d][l]) begin
          line = line | LINE_ID_W'(l);
        end
      end
      o_cam_line[d] = line;
    end

    assign o_cam_claimed[d] = |cam_claim[d];
    assign o_cam_leaving[d] = |cam_leave[d];
    assign o_cam_orphan[d]  = |((cam_claim[d] | cam_leave[d]) & ~live_r);
  end

  // TAKEN CLAIMS
  // A snoop's TAKEN at P3 follows its lookup at P2 by one cycle, so the claim it names is the
  // one this port matched in the cycle before. A claim made at P3 while the lookup was at P2 is
  // added, as the directory slice sees it through its bypass.
  logic     [L-1:0] taken_vec_r    [D];
  logic     [L-1:0] taken_vec_nxt  [D];
  granule_t         taken_granule_r[D];
  logic     [L-1:0] taken_hit;

  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      taken_vec_nxt[d] = cam_claim[d];
      if (i_claim_valid[d] && (i_cmd_granule[d] == i_cam_granule[d])) begin
        taken_vec_nxt[d] = taken_vec_nxt[d] | data_vec[d];
      end
    end
    taken_hit = '0;
    for (int unsigned d = 0; d < D; d++) begin
      if (i_taken_valid[d]) begin
        taken_hit = taken_hit | taken_vec_r[d];
      end
    end
    for (int unsigned l = 0; l < L; l++) begin
      taken_hit[l] = taken_hit[l] && ((state_r[l] == LN_CLAIM) || (state_r[l] == LN_ARM));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned d = 0; d < D; d++) begin
        taken_vec_r[d] <= '0;
      end
    end else begin
      for (int unsigned d = 0; d < D; d++) begin
        taken_vec_r[d] <= taken_vec_nxt[d];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned d = 0; d < D; d++) begin
      taken_granule_r[d] <= i_cam_granule[d];
    end
  end

  // HAND-OFF TO THE TRACKER
  // A released claim is first armed for a cycle. The armed claim no longer shows as a claim, so
  // only a lookup made before arming can take it, and its TAKEN arrives while it is armed. An
  // offered claim therefore cannot be taken in the cycle it leaves.
  handoff_e         ho_r;
  handoff_e         ho_nxt;
  line_id_t         ho_line_r;
  logic     [L-1:0] arm_vec;
  line_id_t         arm_line;
  logic             arm_any;
  logic             arm;
  logic             offer;
  logic             wb_done;
  rcl_wb_t          wb_r;

  always_comb begin
    for (int unsigned l = 0; l < L; l++) begin
      arm_vec[l] = (state_r[l] == LN_CLAIM) && !live_r[l] && !taken_hit[l];
    end
  end

  rpf_pick_first #(
      .N(L)
  ) u_pick_arm (
      .i_vec  (arm_vec),
      .o_idx  (arm_line),
      .o_valid(arm_any)
  );

  assign arm = (ho_r == HO_IDLE) && arm_any;
  // The armed line is read through a one-hot match, which stays inside the table.
  logic     [L-1:0] ho_vec;
  granule_t         ho_granule;

  always_comb begin
    ho_granule = '0;
    for (int unsigned l = 0; l < L; l++) begin
      ho_vec[l] = (ho_line_r == LINE_ID_W'(l));
      if (ho_vec[l]) begin
        ho_granule = ho_granule | granule_r[l];
      end
    end
  end

  assign offer   = (ho_r == HO_ARM) && !(|(taken_hit & ho_vec));
  assign wb_done = (ho_r == HO_OFFER) && i_wb_ready;

  always_comb begin
    ho_nxt = ho_r;
    case (ho_r)
      HO_IDLE:  ho_nxt = arm ? HO_ARM : HO_IDLE;
      HO_ARM:   ho_nxt = offer ? HO_OFFER : HO_IDLE;
      HO_OFFER: ho_nxt = wb_done ? HO_IDLE : HO_OFFER;
      default:  ho_nxt = HO_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (arm) begin
      ho_line_r <= arm_line;
    end
    if (offer) begin
      wb_r.granule <= ho_granule;
      wb_r.line <= ho_line_r;
    end
  end

  assign o_wb_valid = (ho_r == HO_OFFER);
  assign o_wb = wb_r;

  // LINE RETURN
  logic     [L-1:0] free_vec;
  line_id_t         free_line;
  logic             free_any;
  logic             lb_free_valid_r;
  line_id_t         lb_free_line_r;

  always_comb begin
    for (int unsigned l = 0; l < L; l++) begin
      free_vec[l] = (state_r[l] == LN_FREE);
    end
  end

  rpf_pick_first #(
      .N(L)
  ) u_pick_free (
      .i_vec  (free_vec),
      .o_idx  (free_line),
      .o_valid(free_any)
  );

  always_ff @(posedge i_clk) begin
    if (free_any) begin
      lb_free_line_r <= free_line;
    end
  end

  assign o_lb_free_valid = lb_free_valid_r;
  assign o_lb_free_line  = lb_free_line_r;

  // NEXT STATE
  always_comb begin
    for (int unsigned l = 0; l < L; l++) begin
      state_nxt[l] = state_r[l];
      live_nxt[l]  = live_r[l];

      if (answer_vec[l]) begin
        state_nxt[l] = i_answer_dirty ? LN_DATA : LN_FREE;
      end
      if (i_poison_valid && (i_poison_line == LINE_ID_W'(l))) begin
        state_nxt[l] = i_poison_keep ? LN_DATA : LN_FREE;
      end
      for (int unsigned k = 0; k <= D; k++) begin
        if (drop_vec[k][l]) begin
          state_nxt[l] = LN_FREE;
        end
      end
      for (int unsigned d = 0; d < D; d++) begin
        if (i_claim_valid[d] && data_vec[d][l]) begin
          state_nxt[l] = LN_CLAIM;
        end
        if (i_release_valid[d] && live_r[l] && (state_r[l] != LN_NONE) &&
            (entry_r[l] == i_cmd_entry[d])) begin
          live_nxt[l] = 1'b0;
        end
      end
      if (taken_hit[l]) begin
        state_nxt[l] = LN_NONE;
      end
      if (arm && (arm_line == LINE_ID_W'(l))) begin
        state_nxt[l] = LN_ARM;
      end
      if (offer && (ho_line_r == LINE_ID_W'(l))) begin
        state_nxt[l] = LN_OFFER;
      end
      if (wb_done && (ho_line_r == LINE_ID_W'(l))) begin
        state_nxt[l] = LN_NONE;
      end
      if (free_any && (free_line == LINE_ID_W'(l))) begin
        state_nxt[l] = LN_NONE;
      end

      // A line named by the line buffer is unused, whatever a release of its last owner says.
      if (i_reserve_valid && (i_reserve_line == LINE_ID_W'(l))) begin
        state_nxt[l] = LN_WAIT;
        live_nxt[l]  = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < L; l++) begin
      if (i_reserve_valid && (i_reserve_line == LINE_ID_W'(l))) begin
        entry_r[l] <= i_reserve_entry;
        gidx_r[l] <= i_reserve_gidx;
        granule_r[l] <= i_reserve_granule;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned l = 0; l < L; l++) begin
        state_r[l] <= LN_NONE;
      end
      live_r <= '0;
      ho_r <= HO_IDLE;
      lb_free_valid_r <= 1'b0;
    end else begin
      for (int unsigned l = 0; l < L; l++) begin
        state_r[l] <= state_nxt[l];
      end
      live_r <= live_nxt;
      ho_r <= ho_nxt;
      lb_free_valid_r <= free_any;
    end
  end

  always_comb begin
    o_entry_holds = '0;
    for (int unsigned l = 0; l < L; l++) begin
      if (live_r[l] && ((state_r[l] == LN_WAIT) || (state_r[l] == LN_DATA))) begin
        o_entry_holds[entry_r[l]] = 1'b1;
      end
    end
  end

  // ASSERTIONS
  logic [L-1:0] drop_all;

  always_comb begin
    drop_all = '0;
    for (int unsigned k = 0; k <= D; k++) begin
      drop_all = drop_all | drop_vec[k];
    end
  end

  function automatic logic [L-1:0] cam_state_vec(line_state_e state);
    logic [L-1:0] vec;
    for (int unsigned l = 0; l < L; l++) begin
      vec[l] = (state_r[l] == state);
    end
    return vec;
  endfunction

  a_reserve_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reserve_valid |-> (i_reserve_line < LINE_ID_W'(L)) && (state_r[i_reserve_line] == LN_NONE));

  a_answer_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(answer_vec));

  a_wb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_valid && !i_wb_ready |=> o_wb_valid && $stable(
      o_wb
  ));

  a_offer_not_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ho_r == HO_OFFER) |-> !taken_hit[ho_line_r]);

  for (genvar d = 0; d < D; d++) begin : g_assert
    a_claim_has_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_claim_valid[d] |-> $onehot(
        data_vec[d]
    ));

    a_cam_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cam_claim[d]));

    // A drop frees data that no claim can still take.
    a_drop_not_claimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim_valid[d] |-> (data_vec[d] & drop_all) == '0);

    // The TAKEN names the granule this port looked up in the cycle before.
    a_taken_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_taken_valid[d] |-> (taken_granule_r[d] == i_cmd_granule[d]) && $onehot(
        taken_vec_r[d] & (cam_state_vec(LN_CLAIM) | cam_state_vec(LN_ARM))
    ));

    a_release_claims_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid[d] |-> !o_entry_holds[i_cmd_entry[d]]);
  end

  for (genvar k = 0; k <= D; k++) begin : g_assert_drop
    a_drop_single :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(drop_vec[k]));
  end

  a_poison_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_poison_valid |-> (state_r[i_poison_line] == LN_WAIT) && live_r[i_poison_line] &&
    !answer_vec[i_poison_line]);

  a_lookup_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lookup_vec));

endmodule
