// Recall entry table and the next state of every granule it recalls
module rpf_rcl_entries
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_rcl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // allocation
    input logic [NUM_DIR_SLICES-1:0] i_alloc_valid,
    input rcl_alloc_t [NUM_DIR_SLICES-1:0] i_alloc,
    input logic [NUM_DIR_SLICES-1:0][NUM_RECALL-1:0] i_alloc_onehot,
    // message committed
    input logic i_send_valid,
    input rcl_id_t i_send_entry,
    input gidx_t i_send_gidx,
    input logic i_send_lined,
    // outcome ops loaded
    input logic [NUM_DIR_SLICES-1:0] i_up_load,
    input rcl_id_t [NUM_DIR_SLICES-1:0] i_up_entry,
    input gidx_t [NUM_DIR_SLICES-1:0] i_up_gidx,
    // commands, per entry
    input logic [NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] i_cmd_cells,
    input logic [NUM_RECALL-1:0] i_cmd_kill,
    input logic [NUM_RECALL-1:0] i_cmd_own,
    input logic [NUM_RECALL-1:0] i_cmd_gone,
    input logic [NUM_RECALL-1:0] i_cmd_set,
    input logic [NUM_RECALL-1:0] i_cmd_set_shared,
    input logic [NUM_RECALL-1:0] i_cmd_release,
    // release ops loaded
    input logic [NUM_RECALL-1:0] i_rel_here,
    // timeouts
    input logic i_fire_valid,
    input rcl_id_t i_fire_entry,
    input gidx_t i_fire_gidx,
    input logic i_fire_lined,
    input logic i_poison_valid,
    input rcl_id_t i_poison_entry,
    input gidx_t i_poison_gidx,
    output logic o_poison_keep,
    // slice answer
    input logic i_answer_valid,
    input rcl_id_t i_answer_entry,
    input gidx_t i_answer_gidx,
    input logic i_answer_dirty,
    // table
    output logic [NUM_RECALL-1:0] o_valid,
    output logic [NUM_RECALL-1:0] o_releasing,
    output logic [NUM_RECALL-1:0] o_ue,
    output logic [NUM_RECALL-1:0] o_single,
    output gidx_t [NUM_RECALL-1:0] o_single_gidx,
    output region_t [NUM_RECALL-1:0] o_region,
    output dslice_id_t [NUM_RECALL-1:0] o_dslice,
    output gran_state_e [NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] o_state,
    output gstate_e [NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] o_held,
    output logic [NUM_RECALL-1:0][GRANULES_PER_REGION-1:0] o_lined
);

  localparam int unsigned E = NUM_RECALL;
  localparam int unsigned G = GRANULES_PER_REGION;
  localparam int unsigned D = NUM_DIR_SLICES;

  // ENTRIES
  logic [E-1:0] valid_r;
  logic [E-1:0] valid_nxt;
  logic [E-1:0] releasing_r;  // release op issued
  logic [E-1:0] releasing_nxt;
  logic [E-1:0] ue_r;
  logic [E-1:0] single_r;  // granule entry
  gidx_t single_gidx_r[E];
  region_t region_r[E];
  dslice_id_t dslice_r[E];
  gran_state_e gs_r[E][G];
  gran_state_e gs_nxt[E][G];
  gstate_e gst_r[E][G];  // granule state the entry holds
  gstate_e gst_nxt[E][G];
  logic [G-1:0] lined_r[E];  // a line was reserved with the message
  logic [G-1:0] lined_nxt[E];

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      o_single_gidx[e] = single_gidx_r[e];
      o_region[e] = region_r[e];
      o_dslice[e] = dslice_r[e];
      o_lined[e] = lined_r[e];
      for (int unsigned g = 0; g < G; g++) begin
        o_state[e][g] = gs_r[e][g];
        o_held[e][g]  = gst_r[e][g];
      end
    end
  end

  assign o_valid = valid_r;
  assign o_releasing = releasing_r;
  assign o_ue = ue_r;
  assign o_single = single_r;

  // ALLOCATION
  // A region entry allocated beside granule entries of its region leaves their granules to
  // them. A victim's row already shows them I, but an uncorrectable region counts every granule
  // present, and two messages for one granule must never be out at a slice.
  logic [E-1:0] alloc_here;
  logic [E-1:0] alloc_ue;
  logic [2*G-1:0] alloc_gstates[E];
  logic [G-1:0] alloc_covered[E];  // granules that a live granule entry already recalls
  logic [G-1:0] covered[D];

  always_comb begin
    for (int unsigned d = 0; d < D; d++) begin
      covered[d] = '0;
      for (int unsigned e = 0; e < E; e++) begin
        if (valid_r[e] && single_r[e] && (region_r[e] == i_alloc[d].region)) begin
          covered[d] = covered[d] | (G'(1) << single_gidx_r[e]);
        end
      end
    end
    for (int unsigned e = 0; e < E; e++) begin
      alloc_here[e] = 1'b0;
      alloc_ue[e] = 1'b0;
      alloc_gstates[e] = '0;
      alloc_covered[e] = '0;
      for (int unsigned d = 0; d < D; d++) begin
        if (i_alloc_onehot[d][e]) begin
          alloc_here[e] = 1'b1;
          alloc_ue[e] = alloc_ue[e] | i_alloc[d].ue;
          alloc_gstates[e] = alloc_gstates[e] | i_alloc[d].gstates;
          alloc_covered[e] = alloc_covered[e] | (i_alloc[d].single ? '0 : covered[d]);
        end
      end
    end
  end

  // TIMEOUT EVENTS
  logic [E-1:0] fire_here;
  logic [G-1:0] fire_cells;
  logic [E-1:0] poison_here;
  logic [G-1:0] poison_cells;
  logic         poison_killed;

  assign fire_cells   = G'(1) << i_fire_gidx;
  assign poison_cells = G'(1) << i_poison_gidx;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      fire_here[e]   = i_fire_valid && !i_fire_lined && (i_fire_entry == RCL_ID_W'(e));
      poison_here[e] = i_poison_valid && (i_poison_entry == RCL_ID_W'(e));
    end
  end

  // The poisoned line is kept as data only if the granule is still waiting for its answer after
  // this cycle's commands, as the granule next state decides.
  assign poison_killed = i_cmd_cells[i_poison_entry][i_poison_gidx] &&
      i_cmd_kill[i_poison_entry] && (i_cmd_own[i_poison_entry] || i_cmd_gone[i_poison_entry]);
  assign o_poison_keep = (gs_r[i_poison_entry][i_poison_gidx] == GR_SLICE) && !poison_killed;

  // ONE-HOT EVENTS
  // Each event of the cycle is decoded to its entry and then to its granule, so that no
  // granule's next state reads another granule's.
  logic [E-1:0] send_here;
  logic [G-1:0] send_cells;
  logic [G-1:0] up_cells[E];
  logic [E-1:0] ans_here;
  logic [G-1:0] ans_cells;

  assign send_cells = G'(1) << i_send_gidx;
  assign ans_cells  = G'(1) << i_answer_gidx;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      send_here[e] = i_send_valid && (i_send_entry == RCL_ID_W'(e));
      up_cells[e]  = '0;
      for (int unsigned d = 0; d < D; d++) begin
        if (i_up_load[d] && (i_up_entry[d] == RCL_ID_W'(e))) begin
          up_cells[e] = up_cells[e] | (G'(1) << i_up_gidx[d]);
        end
      end
      ans_here[e] = i_answer_valid && valid_r[e] && (i_answer_entry == RCL_ID_W'(e));
    end
  end

  // GRANULE NEXT STATE
  // Per granule: a send or an outcome load of this cycle, then a command, then a slice answer,
  // then an allocation that replaces the whole entry.
  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      for (int unsigned g = 0; g < G; g++) begin
        gran_state_e state;
        gstate_e held;
        logic lined;
        state = gs_r[e][g];
        held  = gst_r[e][g];
        lined = lined_r[e][g];

        if (send_here[e] && send_cells[g]) begin
          state = GR_SLICE;
          lined = i_send_lined;
        end
        if (up_cells[e][g]) begin
          state = GR_UPDATE;
        end

        if (i_cmd_cells[e][g]) begin
          if (i_cmd_set[e]) begin
            held = i_cmd_set_shared[e] ? GS_S : GS_U;
          end
          if (i_cmd_kill[e]) begin
            held = GS_I;
            if (i_cmd_own[e]) begin
              state = GR_IDLE;
            end else if (i_cmd_gone[e]) begin
              case (state)
                GR_PEND, GR_CLEAN, GR_DIRTY: state = GR_IDLE;
                GR_SLICE: state = GR_LATE;
                default: ;
              endcase
            end
          end
        end

        if (fire_here[e] && fire_cells[g]) begin
          case (state)
            GR_SLICE: state = GR_CLEAN;
            GR_LATE:  state = GR_IDLE;
            default:  ;
          endcase
        end
        if (poison_here[e] && poison_cells[g]) begin
          case (state)
            GR_SLICE: state = GR_DIRTY;
            GR_LATE:  state = GR_IDLE;
            default:  ;
          endcase
          lined = 1'b0;
        end

        if (ans_here[e] && ans_cells[g] &&
            ((gs_r[e][g] == GR_SLICE) || (gs_r[e][g] == GR_LATE))) begin
          if (state == GR_SLICE) begin
            state = (i_answer_dirty && lined) ? GR_DIRTY : GR_CLEAN;
          end else begin
            state = GR_IDLE;
          end
          lined = 1'b0;
        end

        if (alloc_here[e]) begin
          state = (alloc_ue[e] || (alloc_gstates[e][2*g+:2] != 2'b00)) ? GR_PEND : GR_IDLE;
          if (alloc_ue[e] || (alloc_gstates[e][2*g+:2] == 2'b11)) begin
            held = GS_U;
          end else begin
            held = gstate_e'(alloc_gstates[e][2*g+:2]);
          end
          if (alloc_covered[e][g]) begin
            state = GR_IDLE;
            held  = GS_I;
          end
          lined = 1'b0;
        end

        gs_nxt[e][g] = state;
        gst_nxt[e][g] = held;
        lined_nxt[e][g] = lined;
      end
    end
  end

  // ENTRY NEXT STATE
  always_comb begin
    valid_nxt = valid_r;
    releasing_nxt = releasing_r | i_rel_here;
    for (int unsigned e = 0; e < E; e++) begin
      if (i_cmd_release[e]) begin
        valid_nxt[e] = 1'b0;
        releasing_nxt[e] = 1'b0;
      end
      if (alloc_here[e]) begin
        valid_nxt[e] = 1'b1;
        releasing_nxt[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < E; e++) begin
      for (int unsigned d = 0; d < D; d++) begin
        if (i_alloc_onehot[d][e]) begin
          region_r[e] <= i_alloc[d].region;
          dslice_r[e] <= DSLICE_W'(d);
          ue_r[e] <= i_alloc[d].ue;
          single_r[e] <= i_alloc[d].single;
          single_gidx_r[e] <= i_alloc[d].gidx;
        end
      end
    end
    gst_r   <= gst_nxt;
    lined_r <= lined_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      releasing_r <= '0;
      for (int unsigned e = 0; e < E; e++) begin
        for (int unsigned g = 0; g < G; g++) begin
          gs_r[e][g] <= GR_IDLE;
        end
      end
    end else begin
      valid_r <= valid_nxt;
      releasing_r <= releasing_nxt;
      gs_r <= gs_nxt;
    end
  end

  // ASSERTIONS
  a_alloc_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      alloc_here
  ) == $countones(
      i_alloc_valid
  ));

  a_send_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_send_valid |-> gs_r[i_send_entry][i_send_gidx] == GR_PEND);

  a_fire_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire_valid |-> valid_r[i_fire_entry] && ((gs_r[i_fire_entry][i_fire_gidx] == GR_SLICE) ||
    (gs_r[i_fire_entry][i_fire_gidx] == GR_LATE)));

  a_fire_lined_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fire_valid |-> i_fire_lined == lined_r[i_fire_entry][i_fire_gidx]);

  a_poison_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_poison_valid |-> valid_r[i_poison_entry] &&
    ((gs_r[i_poison_entry][i_poison_gidx] == GR_SLICE) ||
    (gs_r[i_poison_entry][i_poison_gidx] == GR_LATE)));

  // GRANULE ENTRY CHECKS
  logic [E-1:0] single_twin;
  logic [E-1:0] single_beside_busy;
  logic [E-1:0] single_wide;

  always_comb begin
    for (int unsigned e = 0; e < E; e++) begin
      single_twin[e] = 1'b0;
      single_beside_busy[e] = 1'b0;
      single_wide[e] = 1'b0;
      for (int unsigned g = 0; g < G; g++) begin
        if ((gs_r[e][g] != GR_IDLE) && (gidx_t'(g) != single_gidx_r[e])) begin
          single_wide[e] = valid_r[e] && single_r[e];
        end
      end
      for (int unsigned other = 0; other < E; other++) begin
        if ((other != e) && valid_r[e] && valid_r[other] && single_r[e]
            && (region_r[other] == region_r[e])) begin
          if (single_r[other] && (single_gidx_r[other] == single_gidx_r[e])) begin
            single_twin[e] = 1'b1;
          end
          if (!single_r[other] && (gs_r[other][single_gidx_r[e]] != GR_IDLE)) begin
            single_beside_busy[e] = 1'b1;
          end
        end
      end
    end
  end

  a_single_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) single_twin == '0);

  a_single_one_granule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) single_wide == '0);

  a_single_region_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) single_beside_busy == '0);

  a_single_not_ue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (valid_r & single_r & ue_r) == '0);

endmodule
