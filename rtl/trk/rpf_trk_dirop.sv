// Check and update registers of the tracker, one pair per directory slice, with the fill bypass
module rpf_trk_dirop
  import rpf_pkg::*;
  import rpf_core_pkg::*;
  import rpf_trk_pkg::*;
#(
    parameter int unsigned N = NUM_TRACKERS,
    parameter int unsigned D = NUM_DIR_SLICES
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRIES
    input  trk_entry_t         i_entry        [N],
    input  trk_view_t          i_view         [N],
    input  logic       [N-1:0] i_check_want,
    input  logic       [N-1:0] i_update_want,
    output logic       [N-1:0] o_check_load,
    output logic       [N-1:0] o_update_load,
    output logic       [N-1:0] o_update_direct,

    // DIRECT CHECK OF ADMISSION
    input  logic    [D-1:0] i_check_offer,
    input  trk_id_t         i_check_idx,
    input  dir_op_t         i_check,
    output logic    [D-1:0] o_check_taken,

    // FILLS
    input logic       i_rxdat_take,
    // Only the entry and granted state of a fill are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input trk_rxdat_t i_rxdat,
    /* verilator lint_on UNUSEDSIGNAL */

    // DIRECTORY SLICES
    output logic    [D-1:0] o_dir_check_valid,
    input  logic    [D-1:0] i_dir_check_ready,
    output dir_op_t [D-1:0] o_dir_check,
    output logic    [D-1:0] o_dir_update_valid,
    input  logic    [D-1:0] i_dir_update_ready,
    output dir_op_t [D-1:0] o_dir_update
);

  // PAYLOADS
  dir_op_t check_payload [N];
  dir_op_t update_payload[N];

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      check_payload[index] = '{
          opc: DOP_CHECK,
          granule: i_entry[index].granule,
          tag: tag_of_entry(trk_id_t'(index)),
          req: i_view[index].dir_req,
          snp_op: FSNP_SHARED,
          state: GS_I,
          dirty: 1'b0,
          line: i_entry[index].line,
          retry: 1'b0
      };
      update_payload[index] = check_payload[index];
      update_payload[index].opc = DOP_COMPLETE;
      update_payload[index].state = i_entry[index].granted;
    end
  end

  // FILL BYPASS
  // A completed fill goes straight into the update register of its directory slice when no
  // waiting entry asks for it, which saves a cycle of entry occupancy on every read.
  trk_id_t         fill_entry;
  logic            fill_offer;
  dir_op_t         fill_update;
  logic    [D-1:0] update_offer;
  logic    [D-1:0] update_direct_d;

  assign fill_entry = i_rxdat.entry;
  assign fill_offer = i_rxdat_take && (i_entry[fill_entry].phase == PH_HOME)
      && !i_entry[fill_entry].timed_out && (i_entry[fill_entry].kind != KIND_ATOMIC_ACQ);

  always_comb begin
    fill_update = update_payload[fill_entry];
    fill_update.state = i_rxdat.state;
    for (int unsigned slice = 0; slice < D; slice++) begin
      update_offer[slice] = fill_offer && (i_entry[fill_entry].dslice == dslice_id_t'(slice));
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      o_update_direct[index] = (update_direct_d != '0) && (fill_entry == trk_id_t'(index));
    end
  end

  // SLICE REGISTERS
  // Checks and updates go out per directory slice, so one slice backing up holds no other.
  logic [N-1:0] check_want   [D];
  logic [N-1:0] update_want  [D];
  logic [N-1:0] check_load_d [D];
  logic [N-1:0] update_load_d[D];
  logic [N-1:0] check_acc_d  [D];
  logic [N-1:0] update_acc_d [D];

  for (genvar slice = 0; slice < D; slice++) begin : g_dir
    always_comb begin
      for (int unsigned index = 0; index < N; index++) begin
        check_want[slice][index] = i_check_want[index]
            && (i_entry[index].dslice == dslice_id_t'(slice));
        update_want[slice][index] = i_update_want[index]
            && (i_entry[index].dslice == dslice_id_t'(slice));
      end
    end

    rpf_trk_issue #(
        .N(N),
        .PAYLOAD_T(dir_op_t)
    ) u_check (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_want          (check_want[slice]),
        .i_veto          ('0),
        .i_drop          ('0),
        .i_payload       (check_payload),
        .i_bypass_valid  (i_check_offer[slice]),
        .i_bypass_idx    (i_check_idx),
        .i_bypass_payload(i_check),
        .i_ready         (i_dir_check_ready[slice]),
        .o_valid         (o_dir_check_valid[slice]),
        .o_payload       (o_dir_check[slice]),
        .o_load          (check_load_d[slice]),
        .o_bypass_taken  (o_check_taken[slice]),
        .o_accept        (check_acc_d[slice])
    );

    rpf_trk_issue #(
        .N(N),
        .PAYLOAD_T(dir_op_t)
    ) u_update (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_want          (update_want[slice]),
        .i_veto          ('0),
        .i_drop          ('0),
        .i_payload       (update_payload),
        .i_bypass_valid  (update_offer[slice]),
        .i_bypass_idx    (fill_entry),
        .i_bypass_payload(fill_update),
        .i_ready         (i_dir_update_ready[slice]),
        .o_valid         (o_dir_update_valid[slice]),
        .o_payload       (o_dir_update[slice]),
        .o_load          (update_load_d[slice]),
        .o_bypass_taken  (update_direct_d[slice]),
        .o_accept        (update_acc_d[slice])
    );
  end

  always_comb begin
    o_check_load  = '0;
    o_update_load = '0;
    for (int unsigned slice = 0; slice < D; slice++) begin
      o_check_load  = o_check_load | check_load_d[slice];
      o_update_load = o_update_load | update_load_d[slice];
    end
  end

  // ASSERTIONS
  logic [N-1:0] in_check;
  logic [N-1:0] in_update;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      in_check[index]  = i_entry[index].phase == PH_CHECK;
      in_update[index] = i_entry[index].phase == PH_UPDATING;
    end
  end

  for (genvar slice = 0; slice < D; slice++) begin : g_dir_assert
    a_dir_ops_issued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((check_acc_d[slice] & ~in_check) == '0) && ((update_acc_d[slice] & ~in_update) == '0));
  end

endmodule
