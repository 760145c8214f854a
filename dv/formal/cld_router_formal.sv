// Router proof harness

module cld_router_formal
  import cld_pkg::*;
  import cld_router_check_pkg::*;
#(
    parameter cld_cfg_t CFG = CldDefaultCfg,
    parameter int unsigned NODE = 25,
    parameter int unsigned NEXT_NODE = 26,
    parameter int unsigned FAR_NODE = 0,
    parameter int unsigned TRACK_FLITS = 5,
    parameter logic [cld_pkg::NumPorts-1:0] SENDERS = '1
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Free choices of the upstream senders
    input logic          [NumPorts-1:0] send_i,
    input cld_vc_t       [NumPorts-1:0] send_vc_i,
    input logic          [NumPorts-1:0] send_tail_i,
    input cld_endpoint_t [NumPorts-1:0] send_dst_i,
    input logic          [NumPorts-1:0] send_track_i,

    // Free choices of the downstream receivers
    input logic    [NumPorts-1:0]                 return_i,
    input cld_vc_t [NumPorts-1:0]                 return_vc_i,
    input logic    [NumPorts-1:0][NumClasses-1:0] report_i,

    // Configuration bus, idle during traffic
    input cld_cfgbus_req_t cfg_req_i
);

  localparam logic [NumPorts-1:0] Present = port_present(CFG, NODE);
  localparam logic [NumPorts-1:0] Region = port_region(CFG, NODE);
  localparam logic [NumPorts-1:0] Ejection = {1'b1, Region[NumDirs-1:0]};
  localparam logic [NumDirs-1:0] RouterLinks = Present[NumDirs-1:0] & ~Region[NumDirs-1:0];
  localparam logic [CreditWidth-1:0] FullCredit = CreditWidth'(VcDepth);
  localparam int unsigned LevelWidth = CreditWidth + 1;
  localparam int unsigned SeqWidth = 3;

  // Narrow payload with the destination at the low bits, where the router reads it
  typedef struct packed {
    logic tracked;
    logic [SeqWidth-1:0] seq;
    cld_endpoint_t dst;
  } tag_t;

  localparam int unsigned PayloadWidth = $bits(tag_t);

  typedef struct packed {
    logic valid;
    cld_vc_t vc;
    logic head;
    logic tail;
    cld_route_t route;
    logic [PayloadWidth-1:0] payload;
  } narrow_flit_t;

  narrow_flit_t     [NumPorts-1:0]                              in_flit;
  cld_credit_t      [NumPorts-1:0]                              in_credit;
  narrow_flit_t     [NumPorts-1:0]                              out_flit;
  cld_credit_t      [NumPorts-1:0]                              out_credit;
  cld_cfgbus_rsp_t                                              cfg_rsp;
  logic             [MaxNodes-1:0]                              dest_valid;
  logic                                                         idle;
  cld_route_err_t                                               route_err;

  // Loaded tables, read where the router keeps them
  cld_table_entry_t [MaxNodes-1:0]                              table_view;
  cld_table_entry_t [ NumDirs-1:0][MaxNodes-1:0]                copy_view;

  // Upstream state per input VC
  logic             [NumPorts-1:0][  NumVcs-1:0][ LevelWidth-1:0] up_level;
  logic             [NumPorts-1:0][  NumVcs-1:0]                  up_open;

  // Downstream state per output VC
  logic             [NumPorts-1:0][  NumVcs-1:0][ LevelWidth-1:0] down_level;
  logic             [NumPorts-1:0][  NumVcs-1:0]                  down_open;

  // Tracked packet
  logic                                                         track_on_q;
  cld_port_t                                                    track_port_q;
  cld_vc_t                                                      track_vc_q;
  cld_endpoint_t                                                track_dst_q;
  logic                                                         track_sunk_q;
  logic             [SeqWidth-1:0]                              track_in_q;
  logic                                                         track_in_done_q;
  logic             [SeqWidth-1:0]                              track_sunk_out_q;
  logic             [NumPorts-1:0]                              switch_sunk;
  logic             [SeqWidth-1:0]                              track_out_q;
  cld_port_t                                                    track_out_port_q;
  cld_vc_t                                                      track_out_vc_q;
  logic                                                         track_done;
  logic                                                         track_open;
  logic             [NumPorts-1:0]                              in_tracked;
  logic             [NumPorts-1:0]                              in_routable;
  cld_route_t       [NumPorts-1:0]                              in_route;

  // Checks, one bit per port or VC
  logic             [NumPorts-1:0][  NumVcs-1:0]                  credit_spare;
  logic             [NumPorts-1:0][  NumVcs-1:0]                  credit_high;
  logic             [NumPorts-1:0][  NumVcs-1:0]                  overflow;
  logic             [NumPorts-1:0][  NumVcs-1:0]                  interleave;
  logic             [NumPorts-1:0][  NumVcs-1:0]                  grant_held;
  logic             [NumPorts-1:0][  NumVcs-1:0]                  slow_grant;
  logic             [NumPorts-1:0]                              vc_range;
  logic             [NumPorts-1:0]                              wrong_port;
  logic             [NumPorts-1:0]                              wrong_route;
  logic             [NumPorts-1:0]                              track_bad;
  logic                                                         track_twice;
  logic             [NumPorts-1:0]                              dropped;

  // Router state read by the checks
  // Every reference into the router is made in this block and in the lemma instances below,
  // so a renamed or moved signal is changed there only.
  localparam int unsigned InputLevelWidth = $clog2(VcDepth + 1);

  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_active;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_sink;
  cld_port_t     [NumPorts-1:0][ NumVcs-1:0]                 view_out_port;
  cld_vc_t       [NumPorts-1:0][ NumVcs-1:0]                 view_out_vc;
  cld_route_t    [NumPorts-1:0]                              view_next_route;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_head_routable;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_vc_req;
  cld_port_t     [NumPorts-1:0][ NumVcs-1:0]                 view_vc_req_port;
  cld_vc_t       [NumPorts-1:0][ NumVcs-1:0]                 view_vc_req_vc;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_out_ready;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_vc_gnt;
  logic          [NumPorts-1:0][ NumVcs-1:0][CreditWidth-1:0] view_credit;
  logic          [NumPorts-1:0][ NumVcs-1:0][CreditWidth-1:0] view_credit_reg;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_allocated;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_busy;
  logic          [  NumVcs-1:0][NumPorts-1:0][NumPorts-1:0]  view_sel_beats;
  logic          [NumPorts-1:0][NumPorts-1:0]                view_select;
  logic          [NumPorts-1:0]                              view_out_valid;
  cld_vc_t       [NumPorts-1:0]                              view_out_vc_q;
  logic          [NumPorts-1:0]                              view_out_head;
  logic          [NumPorts-1:0]                              view_out_tail;
  narrow_flit_t  [NumPorts-1:0]                              view_read_flit;
  cld_vc_t       [NumPorts-1:0]                              view_switch_vc;
  logic          [NumPorts-1:0]                              view_in_valid;
  cld_vc_t       [NumPorts-1:0]                              view_in_vc;
  logic          [NumPorts-1:0]                              view_in_head;
  logic          [NumPorts-1:0]                              view_in_tail;
  narrow_flit_t  [NumPorts-1:0]                              view_in_data;
  cld_credit_t   [NumPorts-1:0]                              view_return;
  logic          [NumPorts-1:0][ NumVcs-1:0][           1:0] view_state;
  logic          [NumPorts-1:0][ NumVcs-1:0][InputLevelWidth-1:0] view_level;
  logic          [NumPorts-1:0][ NumVcs-1:0][    VcDepth-1:0] view_read_slot;
  logic          [NumPorts-1:0][ NumVcs-1:0][    VcDepth-1:0] view_write_slot;
  narrow_flit_t  [NumPorts-1:0][ NumVcs-1:0][    VcDepth-1:0] view_storage;
  cld_front_t    [NumPorts-1:0][ NumVcs-1:0]                 view_front;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_buffered;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_in_here;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_pop;
  logic          [NumPorts-1:0][ NumVcs-1:0]                 view_sw_sink;

  assign table_view = u_router.u_route.table_q;
  assign copy_view = u_router.u_route.copy_q;
  assign view_active = u_router.active;
  assign view_sink = u_router.sink;
  assign view_out_port = u_router.out_port;
  assign view_out_vc = u_router.out_vc;
  assign view_next_route = u_router.next_route;
  assign view_head_routable = u_router.head_routable;
  assign view_vc_req = u_router.vc_req;
  assign view_vc_req_port = u_router.vc_req_port;
  assign view_vc_req_vc = u_router.vc_req_vc;
  assign view_out_ready = u_router.out_ready;
  assign view_vc_gnt = u_router.vc_gnt;
  assign view_credit = u_router.u_vc_alloc.credit_count;
  assign view_credit_reg = u_router.u_vc_alloc.credit_q;
  assign view_allocated = u_router.u_vc_alloc.allocated;
  assign view_busy = u_router.u_vc_alloc.busy_q;
  assign view_sel_beats = u_router.u_route.sel_beats_q;
  assign view_select = u_router.u_switch.select_q;
  assign view_out_valid = u_router.u_switch.out_valid_q;
  assign view_out_vc_q = u_router.u_switch.out_vc_q;
  assign view_out_head = u_router.u_switch.out_head_q;
  assign view_out_tail = u_router.u_switch.out_tail_q;
  assign view_read_flit = u_router.read_flit;
  assign view_switch_vc = u_router.u_switch.switch_vc_q;
  assign view_pop = u_router.pop;
  assign view_sw_sink = u_router.sw_sink;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_view
    assign view_in_valid[p] = u_router.gen_input[p].u_input.in_valid_q;
    assign view_in_vc[p] = u_router.gen_input[p].u_input.in_vc_q;
    assign view_in_head[p] = u_router.gen_input[p].u_input.in_head_q;
    assign view_in_tail[p] = u_router.gen_input[p].u_input.in_tail_q;
    assign view_in_data[p] = u_router.gen_input[p].u_input.in_data_q;
    assign view_return[p] = u_router.gen_input[p].u_input.credit_q;
    assign view_state[p] = u_router.gen_input[p].u_input.state_q;
    assign view_level[p] = u_router.gen_input[p].u_input.level_q;
    assign view_read_slot[p] = u_router.gen_input[p].u_input.read_slot_q;
    assign view_write_slot[p] = u_router.gen_input[p].u_input.write_slot_q;
    assign view_storage[p] = u_router.gen_input[p].u_input.storage_q;
    assign view_front[p] = u_router.gen_input[p].u_input.front_q;
    assign view_buffered[p] = u_router.gen_input[p].u_input.buffered_q;
    assign view_in_here[p] = u_router.gen_input[p].u_input.in_here_q;
  end

  // Unit lemmas on the units inside the router
  // Each lemma module computes the lemmas of its unit proof from the unit's own ports and
  // state, and flags every cycle in which the router drives the unit outside the environment
  // of that proof. These instances also reach into the router by name.
  logic [NumPorts-1:0]                                     iu_env_bad;
  logic [NumPorts-1:0]                                     iu_lemma_bad;
  logic [NumPorts-1:0][NumVcs-1:0][InputLevelWidth-1:0]     iu_held;
  logic [NumPorts-1:0][NumVcs-1:0][InputLevelWidth-1:0]     iu_up_level;
  logic [NumPorts-1:0][NumVcs-1:0]                         iu_up_open;
  logic [NumPorts-1:0][NumVcs-1:0][2:0]                    iu_up_flits;
  logic                                                    va_env_bad;
  logic                                                    va_lemma_bad;
  logic [NumPorts-1:0][NumVcs-1:0]                         va_held;
  logic [NumPorts-1:0][NumVcs-1:0]                         va_open;
  logic [NumPorts-1:0][NumVcs-1:0][CreditWidth-1:0]        va_down_level;
  logic [NumPorts-1:0][NumVcs-1:0][1:0]                    va_unreported;
  logic                                                    sw_lemma_bad;
  logic                                                    rt_env_bad;
  logic                                                    rt_lemma_bad;
  logic                                                    rt_ranked;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_input_lemma
    logic                  track_bad;
    logic [NumVcs-1:0]     front_bad;
    logic [NumVcs-1:0]     empty_bad;
    logic [NumVcs-1:0]     level_bad;
    logic                  credit_bad;
    logic                  drop_bad;
    logic                  idle_bad;
    logic [NumVcs-1:0]     count_bad;
    logic [NumVcs-1:0]     slot_bad;
    logic                  place_bad;
    logic [NumClasses-1:0] report_bad;
    tag_t                  tag;

    // Follow the flits of the tracked packet
    assign tag = tag_t'(in_flit[p].payload);

    cld_input_unit_lemma #(
        .flit_t  (narrow_flit_t),
        .credit_t(cld_credit_t)
    ) u_lemma (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flit_i(u_router.in_flit[p]),
        .credit_i(u_router.in_credit_o[p]),
        .report_enable_i(u_router.report_enable[p]),
        .region_port_i(u_router.region_port),
        .front_valid_i(u_router.front_valid[p]),
        .front_i(u_router.front[p]),
        .active_i(u_router.active[p]),
        .sink_i(u_router.sink[p]),
        .pop_i(u_router.pop[p]),
        .alloc_i(u_router.vc_gnt[p]),
        .read_flit_i(u_router.read_flit[p]),
        .bad_vc_i(u_router.bad_vc[p]),
        .idle_i(u_router.input_idle[p]),
        .view_in_i(u_router.gen_input[p].u_input.in_q),
        .view_in_here_i(u_router.gen_input[p].u_input.in_here_q),
        .view_in_valid_i(u_router.gen_input[p].u_input.in_valid_q),
        .view_in_vc_i(u_router.gen_input[p].u_input.in_vc_q),
        .view_level_i(u_router.gen_input[p].u_input.level_q),
        .view_read_slot_i(u_router.gen_input[p].u_input.read_slot_q),
        .view_write_slot_i(u_router.gen_input[p].u_input.write_slot_q),
        .view_storage_i(u_router.gen_input[p].u_input.storage_q),
        .view_buffered_i(u_router.gen_input[p].u_input.buffered_q),
        .view_front_i(u_router.gen_input[p].u_input.front_q),
        .view_pending_i(u_router.gen_input[p].u_input.pending),
        .view_state_i(u_router.gen_input[p].u_input.state_q),
        .view_out_port_i(u_router.gen_input[p].u_input.out_port_q),
        .mark_i(in_flit[p].valid && tag.tracked),
        .up_level_o(iu_up_level[p]),
        .up_open_o(iu_up_open[p]),
        .up_flits_o(iu_up_flits[p]),
        .held_o(iu_held[p]),
        .env_bad_o(iu_env_bad[p]),
        .track_bad_o(track_bad),
        .front_bad_o(front_bad),
        .empty_bad_o(empty_bad),
        .level_bad_o(level_bad),
        .credit_bad_o(credit_bad),
        .drop_bad_o(drop_bad),
        .idle_bad_o(idle_bad),
        .count_bad_o(count_bad),
        .slot_bad_o(slot_bad),
        .place_bad_o(place_bad),
        .report_bad_o(report_bad)
    );

    assign iu_lemma_bad[p] = track_bad || front_bad != '0 || empty_bad != '0 ||
        level_bad != '0 || credit_bad || drop_bad || idle_bad || count_bad != '0 ||
        slot_bad != '0 || place_bad || report_bad != '0;
  end

  logic [NumPorts-1:0][NumVcs-1:0] va_grant_twice;
  logic [NumPorts-1:0][NumVcs-1:0] va_grant_held;
  logic [NumPorts-1:0][NumVcs-1:0] va_hold_bad;
  logic [NumPorts-1:0][NumVcs-1:0] va_credit_bad;
  logic [NumPorts-1:0][NumVcs-1:0] va_kind_bad;
  logic [NumPorts-1:0][NumVcs-1:0] va_reuse_early;
  logic [NumPorts-1:0][NumVcs-1:0] va_report_bad;
  logic                            va_idle_bad;
  logic [NumPorts-1:0]             va_env_port_bad;

  cld_vc_alloc_lemma #(
      .NUM_PORTS(NumPorts),
      .credit_t (cld_credit_t)
  ) u_vc_alloc_lemma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ejection_i(u_router.ejection),
      .req_valid_i(u_router.vc_req),
      .req_port_i(u_router.vc_req_port),
      .req_vc_i(u_router.vc_req_vc),
      .gnt_i(u_router.vc_gnt),
      .sent_i(u_router.sent),
      .sent_vc_i(u_router.sent_vc),
      .sent_head_i(u_router.sent_head),
      .sent_tail_i(u_router.sent_tail),
      .credit_i(u_router.credit_back),
      .grantable_i(u_router.out_grantable),
      .has_credit_i(u_router.out_has_credit),
      .credit_count_i(u_router.out_credit),
      .idle_i(u_router.outputs_idle),
      .view_busy_i(u_router.u_vc_alloc.busy_q),
      .view_credit_i(u_router.u_vc_alloc.credit_q),
      .view_allocated_i(u_router.u_vc_alloc.allocated),
      .view_charge_i(u_router.u_vc_alloc.charge),
      .view_unreported_i(u_router.u_vc_alloc.unreported_q),
      .granted_o(),
      .held_o(va_held),
      .open_o(va_open),
      .down_level_o(va_down_level),
      .unreported_o(va_unreported),
      .env_bad_o(va_env_port_bad),
      .grant_twice_o(va_grant_twice),
      .grant_held_o(va_grant_held),
      .hold_bad_o(va_hold_bad),
      .credit_bad_o(va_credit_bad),
      .kind_bad_o(va_kind_bad),
      .reuse_early_o(va_reuse_early),
      .report_bad_o(va_report_bad),
      .idle_bad_o(va_idle_bad)
  );

  assign va_env_bad = va_env_port_bad != '0;
  assign va_lemma_bad = va_grant_twice != '0 || va_grant_held != '0 || va_hold_bad != '0 ||
      va_credit_bad != '0 || va_kind_bad != '0 || va_reuse_early != '0 || va_report_bad != '0 ||
      va_idle_bad;

  logic [NumPorts-1:0] sw_input_twice;
  logic [NumPorts-1:0] sw_output_twice;
  logic [NumPorts-1:0] sw_pop_stray;
  logic [NumPorts-1:0] sw_sent_bad;
  logic [NumPorts-1:0] sw_cross_bad;
  logic [NumPorts-1:0] sw_select_bad;

  cld_sw_alloc_xbar_lemma #(
      .NUM_PORTS(NumPorts),
      .flit_t(narrow_flit_t)
  ) u_switch_lemma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(u_router.sw_req),
      .req_spec_i(u_router.sw_spec),
      .req_sink_i(u_router.sw_sink),
      .req_vc_first_i(u_router.sw_vc_first),
      .req_head_i(u_router.sw_head),
      .req_tail_i(u_router.sw_tail),
      .req_port_i(u_router.sw_port),
      .req_vc_i(u_router.sw_vc),
      .vc_gnt_i(u_router.vc_gnt),
      .read_flit_i(u_router.read_flit),
      .next_route_i(u_router.next_route),
      .pop_i(u_router.pop),
      .sent_i(u_router.sent),
      .sent_vc_i(u_router.sent_vc),
      .sent_head_i(u_router.sent_head),
      .sent_tail_i(u_router.sent_tail),
      .out_flit_i(out_flit),
      .view_select_i(u_router.u_switch.select_q),
      .view_switch_vc_i(u_router.u_switch.switch_vc_q),
      .input_twice_o(sw_input_twice),
      .output_twice_o(sw_output_twice),
      .pop_stray_o(sw_pop_stray),
      .sent_bad_o(sw_sent_bad),
      .cross_bad_o(sw_cross_bad),
      .select_bad_o(sw_select_bad)
  );

  assign sw_lemma_bad = sw_input_twice != '0 || sw_output_twice != '0 || sw_pop_stray != '0 ||
      sw_sent_bad != '0 || sw_cross_bad != '0 || sw_select_bad != '0;

  logic [NumPorts-1:0]             rt_in_route_bad;
  logic [NumPorts-1:0]             rt_next_route_bad;
  logic [NumPorts-1:0][NumVcs-1:0] rt_request_bad;
  logic                            rt_rank_bad;

  cld_route_lemma #(
      .CFG(CFG),
      .flit_t(narrow_flit_t)
  ) u_route_lemma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(cld_node_t'(NODE)),
      .port_present_i(Present),
      .port_region_i(Region),
      .in_flit_i(in_flit),
      .in_route_i(u_router.in_route),
      .next_dst_i(u_router.next_dst),
      .next_port_i(u_router.next_port_q),
      .next_rsp_i(u_router.next_rsp_q),
      .next_due_i(u_router.next_due),
      .next_route_i(u_router.next_route),
      .head_i(u_router.head_routable),
      .head_route_i(u_router.head_route),
      .out_credit_i(u_router.out_credit),
      .req_valid_i(u_router.vc_req),
      .req_port_i(u_router.vc_req_port),
      .req_vc_i(u_router.vc_req_vc),
      .table_view_i(table_view),
      .copy_view_i(copy_view),
      .view_sel_beats_i(u_router.u_route.sel_beats_q),
      .view_sel_beats_high_i(u_router.u_route.sel_beats_high_q),
      .ranked_o(rt_ranked),
      .env_bad_o(rt_env_bad),
      .in_route_bad_o(rt_in_route_bad),
      .next_route_bad_o(rt_next_route_bad),
      .request_bad_o(rt_request_bad),
      .rank_bad_o(rt_rank_bad)
  );

  assign rt_lemma_bad = rt_in_route_bad != '0 || rt_next_route_bad != '0 ||
      rt_request_bad != '0 || rt_rank_bad;

  // Take a lemma only while the router has kept every unit inside the environment of its proof
  // from reset up to this cycle, so a router that leaves it fails the environment check instead
  // of being ruled out by the lemma.
  logic env_bad;
  logic env_kept_q;
  logic lemma_bad;

  assign env_bad = iu_env_bad != '0 || va_env_bad || rt_env_bad;
  assign lemma_bad = iu_lemma_bad != '0 || va_lemma_bad || sw_lemma_bad || rt_lemma_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      env_kept_q <= 1'b1;
    end else begin
      env_kept_q <= env_kept_q && !env_bad;
    end
  end

  // Rebuild the flit of each switch input from the buffer read of stage 2
  narrow_flit_t [NumPorts-1:0]             view_switch;
  logic         [NumPorts-1:0][NumVcs-1:0] view_pending;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      view_switch[p]       = view_read_flit[p];
      view_switch[p].valid = view_return[p].valid;
      view_switch[p].vc    = view_switch_vc[p];
      for (int v = 0; v < NumVcs; v++) begin
        view_pending[p][v] = view_return[p].valid && view_return[p].vc == cld_vc_t'(v);
      end
    end
  end

  // Count the flits of every open packet upstream, which ends at MaxPacketFlits
  logic [NumPorts-1:0][NumVcs-1:0][2:0] up_flits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_flits_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (in_flit[p].valid && in_flit[p].vc == cld_vc_t'(v)) begin
            up_flits_q[p][v] <= in_flit[p].tail ? 3'd0 : up_flits_q[p][v] + 1'b1;
          end
        end
      end
    end
  end

  // Shape legal flits from the free choices
  always_comb begin
    logic claimed;
    claimed = track_on_q;
    for (int p = 0; p < NumPorts; p++) begin
      tag_t    tag;
      logic    head;
      logic    rsp;
      cld_vc_t vc;

      vc = send_vc_i[p];
      head = !up_open[p][vc];
      rsp = vc >= VcRspEscape;

      // Tag one packet at a time, on the lowest port that asks
      in_tracked[p] = head ? (send_track_i[p] && !claimed) :
          (track_on_q && !track_in_done_q && track_port_q == cld_port_t'(p) && track_vc_q == vc);
      claimed |= send_track_i[p];
      in_route[p] = route_at(table_view[send_dst_i[p].node], send_dst_i[p], cld_node_t'(NODE), rsp);
      in_routable[p] = forwards(in_route[p], send_dst_i[p].node == cld_node_t'(NODE), Present,
                                Ejection, RouterLinks);

      tag.tracked = in_tracked[p];
      tag.seq = (in_tracked[p] && !head) ? track_in_q : '0;
      tag.dst = send_dst_i[p];

      in_flit[p].valid = send_i[p] && Present[p] && SENDERS[p] && vc < cld_vc_t'(NumVcs) &&
          up_level[p][vc] < LevelWidth'(VcDepth);
      in_flit[p].vc = vc;
      in_flit[p].head = head;
      in_flit[p].tail = send_tail_i[p] ||
          (in_tracked[p] && tag.seq == SeqWidth'(TRACK_FLITS - 1)) ||
          (!head && up_flits_q[p][vc] == 3'(MaxPacketFlits - 1));
      in_flit[p].route = in_route[p];
      in_flit[p].payload = tag;
    end
  end

  // Return credits only for buffered flits
  logic [NumPorts-1:0][NumClasses-1:0] down_report;

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      out_credit[o].valid = return_i[o] && return_vc_i[o] < cld_vc_t'(NumVcs) &&
          down_level[o][return_vc_i[o]] != '0;
      out_credit[o].vc = return_vc_i[o];
      out_credit[o].report = down_report[o];
    end
  end

  // Report downstream allocations of adaptive heads as a router would
  // A router link reports a head only after it has arrived and while it is unreported, and
  // at the latest with the credit of its packet's tail, which is the credit that empties the
  // VC once the tail has arrived. Other links send no reports.

  logic [NumPorts-1:0][NumClasses-1:0] down_unreported_q;
  logic [NumPorts-1:0][NumClasses-1:0] tail_credit;
  logic [NumPorts-1:0][NumClasses-1:0] head_arrive;
  logic [NumPorts-1:0][NumClasses-1:0] reuse_early;

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned w;
        logic        link;
        w = c * ClassVcs + 1;
        link = o < NumDirs && RouterLinks[o%NumDirs];
        head_arrive[o][c] = link && out_flit[o].valid && out_flit[o].head &&
            out_flit[o].vc == cld_vc_t'(w);
        tail_credit[o][c] = down_unreported_q[o][c] && !down_open[o][w] &&
            down_level[o][w] == LevelWidth'(1) && return_i[o] && return_vc_i[o] == cld_vc_t'(w);
        down_report[o][c] = link && down_unreported_q[o][c] &&
            (report_i[o][c] || tail_credit[o][c]);

        // A head follows an unreported one only into an empty buffer, which the link rule
        // rules out, so no head may arrive before the report of the one ahead
        reuse_early[o][c] = head_arrive[o][c] && down_unreported_q[o][c] && !down_report[o][c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      down_unreported_q <= '0;
    end else begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int c = 0; c < NumClasses; c++) begin
          if (head_arrive[o][c]) begin
            down_unreported_q[o][c] <= 1'b1;
          end else if (down_report[o][c]) begin
            down_unreported_q[o][c] <= 1'b0;
          end
        end
      end
    end
  end

  cld_router #(
      .CFG(CFG),
      .flit_t(narrow_flit_t),
      .credit_t(cld_credit_t)
  ) u_router (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(cld_node_t'(NODE)),
      .port_present_i(Present),
      .port_region_i(Region),
      .in_flit_i(in_flit),
      .in_credit_o(in_credit),
      .out_flit_o(out_flit),
      .out_credit_i(out_credit),
      .cfg_req_i(cfg_req_i),
      .cfg_rsp_o(cfg_rsp),
      .dest_valid_o(dest_valid),
      .idle_o(idle),
      .route_err_o(route_err)
  );

  // Track upstream credits and packets, and downstream buffers and packets
  cld_vc_level #(
      .flit_t  (narrow_flit_t),
      .credit_t(cld_credit_t)
  ) u_up_level (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .present_i(Present),
      .flit_i   (in_flit),
      .credit_i (in_credit),
      .level_o  (up_level),
      .open_o   (up_open)
  );

  cld_vc_level #(
      .flit_t  (narrow_flit_t),
      .credit_t(cld_credit_t)
  ) u_down_level (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .present_i(Present),
      .flit_i   (out_flit),
      .credit_i (out_credit),
      .level_o  (down_level),
      .open_o   (down_open)
  );

  // Follow the tracked packet in and out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_on_q       <= 1'b0;
      track_port_q     <= '0;
      track_vc_q       <= '0;
      track_dst_q      <= '0;
      track_sunk_q     <= 1'b0;
      track_in_q       <= '0;
      track_in_done_q  <= 1'b0;
      track_sunk_out_q <= '0;
      track_out_q      <= '0;
      track_out_port_q <= '0;
      track_out_vc_q   <= '0;
    end else begin
      // Free the tag once the packet has left or been sunk whole
      if (track_done) begin
        track_on_q       <= 1'b0;
        track_in_q       <= '0;
        track_in_done_q  <= 1'b0;
        track_sunk_out_q <= '0;
        track_out_q      <= '0;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (in_flit[p].valid && in_tracked[p]) begin
          if (in_flit[p].head) begin
            track_on_q   <= 1'b1;
            track_port_q <= cld_port_t'(p);
            track_vc_q   <= in_flit[p].vc;
            track_dst_q  <= send_dst_i[p];
            track_sunk_q <= !in_routable[p];
          end
          track_in_q      <= track_in_q + 1'b1;
          track_in_done_q <= in_flit[p].tail;
        end
      end
      for (int p = 0; p < NumPorts; p++) begin
        tag_t tag;
        tag = tag_t'(view_switch[p].payload);
        if (switch_sunk[p] && tag.tracked) begin
          track_sunk_out_q <= track_sunk_out_q + 1'b1;
        end
      end
      for (int o = 0; o < NumPorts; o++) begin
        tag_t tag;
        tag = tag_t'(out_flit[o].payload);
        if (out_flit[o].valid && tag.tracked) begin
          track_out_q <= track_out_q + 1'b1;
          if (out_flit[o].head) begin
            track_out_port_q <= cld_port_t'(o);
            track_out_vc_q   <= out_flit[o].vc;
          end
        end
      end
    end
  end

  // Count the cycles an escape or express head is refused a ready output VC
  cld_grant_wait u_grant_wait (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_routable_i(view_head_routable),
      .vc_req_i       (view_vc_req),
      .vc_req_port_i  (view_vc_req_port),
      .vc_req_vc_i    (view_vc_req_vc),
      .out_ready_i    (view_out_ready),
      .vc_gnt_i       (view_vc_gnt),
      .slow_grant_o   (slow_grant)
  );

  // Evaluate the credit, grant and progress checks
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      vc_range[p] = (in_credit[p].valid && in_credit[p].vc >= cld_vc_t'(NumVcs)) ||
          (out_flit[p].valid && out_flit[p].vc >= cld_vc_t'(NumVcs));
      for (int v = 0; v < NumVcs; v++) begin
        logic arrive;
        arrive = out_flit[p].valid && out_flit[p].vc == cld_vc_t'(v);

        credit_spare[p][v] = in_credit[p].valid && in_credit[p].vc == cld_vc_t'(v) &&
            up_level[p][v] == '0 && !(in_flit[p].valid && in_flit[p].vc == cld_vc_t'(v));
        credit_high[p][v] = view_credit[p][v] > FullCredit || view_credit_reg[p][v] > FullCredit ||
            down_level[p][v] > LevelWidth'(VcDepth);
        overflow[p][v] = arrive && down_level[p][v] >= LevelWidth'(VcDepth);
        interleave[p][v] = arrive && (out_flit[p].head == down_open[p][v]);
        grant_held[p][v] = view_allocated[p][v] &&
            view_busy[p][v];
      end
    end
  end

  // Check heads against the loaded tables
  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      tag_t       tag;
      cld_vc_t    w;
      logic       rsp;
      logic       adaptive;
      logic       at_dest;
      logic       permitted;
      cld_route_t here;
      cld_route_t next;
      cld_node_t  next_node;

      tag = tag_t'(out_flit[o].payload);
      w = out_flit[o].vc;
      rsp = w >= VcRspEscape;
      adaptive = (w == VcReqAdaptive || w == VcRspAdaptive);
      at_dest = tag.dst.node == cld_node_t'(NODE);
      here = route_at(table_view[tag.dst.node], tag.dst, cld_node_t'(NODE), rsp);

      // An escape or express head leaves by the escape port, an adaptive one by a permitted port
      permitted = port_permitted(here, o, adaptive, at_dest);
      wrong_port[o] = out_flit[o].valid && out_flit[o].head &&
          (!forwards(here, at_dest, Present, Ejection, RouterLinks) || !permitted);

      // A head to a router carries the next router's entry, one to a sink no route
      next_node = '0;
      next = '0;
      if (o < NumDirs && RouterLinks[o]) begin
        next_node = cld_node_t'(neighbour(CFG, NODE, o));
        next = route_at(copy_view[o][tag.dst.node], tag.dst, next_node, rsp);
      end
      // The rest of an unroutable entry is not defined
      wrong_route[o] = out_flit[o].valid && out_flit[o].head &&
          (next.unroutable ? !out_flit[o].route.unroutable : !same_route(out_flit[o].route, next));
    end
  end

  // Check the tracked packet at every output
  // A sunk packet has gone once every flit of it has been read in stage 2 and not switched
  assign track_done = track_on_q && track_in_done_q &&
      (track_sunk_q ? track_sunk_out_q : track_out_q) == track_in_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic selected;
      selected = 1'b0;
      for (int o = 0; o < NumPorts; o++) begin
        selected |= view_select[o][p];
      end
      switch_sunk[p] = view_return[p].valid && !selected;
    end
  end
  assign track_open = track_out_q != '0 && !(track_in_done_q && track_out_q == track_in_q);

  always_comb begin
    logic [NumPorts-1:0] hit;
    for (int o = 0; o < NumPorts; o++) begin
      tag_t    tag;
      cld_vc_t w;
      logic    kind_ok;
      logic    last;
      tag = tag_t'(out_flit[o].payload);
      w = out_flit[o].vc;
      hit[o] = out_flit[o].valid && tag.tracked;

      // Escape and express heads keep their VC, adaptive ones stay in their class
      if (track_vc_q == VcReqAdaptive || track_vc_q == VcRspAdaptive) begin
        kind_ok = w == track_vc_q || w == track_vc_q - 1'b1;
      end else begin
        kind_ok = w == track_vc_q;
      end
      last = track_in_done_q && tag.seq == track_in_q - 1'b1;

      track_bad[o] = hit[o] && (!track_on_q || track_sunk_q || tag.seq != track_out_q ||
          track_out_q >= track_in_q || out_flit[o].head != (tag.seq == '0) ||
          out_flit[o].tail != last ||
          (out_flit[o].head ? (!kind_ok || tag.dst != track_dst_q) :
                              (cld_port_t'(o) != track_out_port_q || w != track_out_vc_q)));

      // No other flit joins the open tracked packet on its output VC
      if (out_flit[o].valid && !tag.tracked && track_open && cld_port_t'(o) == track_out_port_q &&
          w == track_out_vc_q) begin
        track_bad[o] = 1'b1;
      end
    end
    track_twice = (hit & (hit - 1'b1)) != '0;
  end

  // Every flit taken from an input VC enters the crossbar unless it is sunk
  logic [NumPorts-1:0] sunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sunk_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        sunk_q[p] <= |(view_pop[p] & view_sw_sink[p]);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic selected;
      selected = 1'b0;
      for (int o = 0; o < NumPorts; o++) begin
        selected |= view_select[o][p];
      end
      dropped[p] = view_return[p].valid && !sunk_q[p] && !selected;
    end
  end

  // Relate the harness counters to the router state, so the credit proof is inductive
  logic [NumPorts-1:0][NumVcs-1:0] input_count_bad;
  logic [NumPorts-1:0][NumVcs-1:0] slot_bad;
  logic [NumPorts-1:0][NumVcs-1:0] output_count_bad;
  logic [NumPorts-1:0]             input_register_bad;
  logic [NumPorts-1:0]             output_register_bad;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_input_view
    always_comb begin
      input_register_bad[p] = (view_in_valid[p] &&
                         view_in_vc[p] >= cld_vc_t'(NumVcs)) ||
          (view_return[p].valid &&
           view_return[p].vc >= cld_vc_t'(NumVcs));
      for (int v = 0; v < NumVcs; v++) begin
        input_register_bad[p] |= view_state[p][v] == 2'd3;
        input_register_bad[p] |= view_in_here[p][v] !=
            (view_in_valid[p] && view_in_vc[p] == cld_vc_t'(v));
        input_register_bad[p] |= view_pending[p][v] && view_level[p][v] == '0;
        input_register_bad[p] |= view_active[p][v] &&
            (view_out_vc[p][v] >= cld_vc_t'(NumVcs) || view_out_port[p][v] >= cld_port_t'(NumPorts));
      end
      for (int v = 0; v < NumVcs; v++) begin
        logic [LevelWidth-1:0] held;
        logic [   VcDepth-1:0] read_slot;
        logic [   VcDepth-1:0] write_slot;
        logic [   VcDepth-1:0] expected_write;
        logic [   VcDepth-1:0] next_slot;
        logic                  front_bad;

        // Flits sent and not yet credited are buffered or in the input register
        // The buffer level still counts a granted flit while its credit is registered.
        held = LevelWidth'(view_level[p][v]) +
            LevelWidth'(view_in_valid[p] && view_in_vc[p] == cld_vc_t'(v));
        input_count_bad[p][v] = held != up_level[p][v] || up_level[p][v] > LevelWidth'(VcDepth);

        read_slot = view_read_slot[p][v];
        write_slot = view_write_slot[p][v];

        // The write slot leads the read slot by the level
        expected_write = read_slot;
        for (int k = 0; k < VcDepth; k++) begin
          if (view_level[p][v] > k) begin
            expected_write = {expected_write[VcDepth-2:0], expected_write[VcDepth-1]};
          end
        end

        // The front register holds the first buffer entry behind the pending flit
        next_slot = view_pending[p][v] ? {read_slot[VcDepth-2:0], read_slot[VcDepth-1]} : read_slot;
        front_bad = view_buffered[p][v] != (view_level[p][v] > InputLevelWidth'(view_pending[p][v]));
        for (int slot = 0; slot < VcDepth; slot++) begin
          if (next_slot[slot] && view_buffered[p][v]) begin
            front_bad |= view_front[p][v] != cld_front_t'({view_storage[p][v][slot].head,
                                                           view_storage[p][v][slot].tail,
                                                           view_storage[p][v][slot].route});
          end
        end
        slot_bad[p][v] = read_slot == '0 || (read_slot & (read_slot - 1'b1)) != '0 ||
            write_slot == '0 || (write_slot & (write_slot - 1'b1)) != '0 ||
            write_slot != expected_write || front_bad;
      end
    end
  end

  // Keep the registered credit ranking of port selection a strict order. It is all zero in
  // the first cycle after reset, when no input VC holds a flit yet.
  logic rank_bad;
  logic ranked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ranked_q <= 1'b0;
    end else begin
      ranked_q <= 1'b1;
    end
  end

  always_comb begin
    rank_bad = 1'b0;
    for (int w = 0; w < NumVcs; w++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int other = o + 1; other < NumPorts; other++) begin
          rank_bad |= ranked_q && view_sel_beats[w][o][other] ==
              view_sel_beats[w][other][o];
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        rank_bad |= !ranked_q && up_level[p][v] != '0;
      end
    end
  end

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      logic [NumPorts-1:0] select;
      select = view_select[o];
      output_register_bad[o] = (select & (select - 1'b1)) != '0 ||
          (view_out_valid[o] && view_out_vc_q[o] >= cld_vc_t'(NumVcs));
      for (int p = 0; p < NumPorts; p++) begin
        output_register_bad[o] |= select[p] && (!view_switch[p].valid ||
                                         view_switch[p].vc >= cld_vc_t'(NumVcs));
      end
      for (int w = 0; w < NumVcs; w++) begin
        logic [LevelWidth-1:0] held;
        held = LevelWidth'(view_credit[o][w]) + down_level[o][w] +
            LevelWidth'(view_out_valid[o] &&
                        view_out_vc_q[o] == cld_vc_t'(w));
        for (int p = 0; p < NumPorts; p++) begin
          held += LevelWidth'(select[p] && view_switch[p].vc == cld_vc_t'(w));
        end
        output_count_bad[o][w] = held != LevelWidth'(VcDepth);
      end
    end
  end

  // Follow packets through the buffers and pipeline registers
  // These invariants did not close an induction in the time of make formal, so only the
  // harness simulation checks them.
  localparam int unsigned Entries = VcDepth + 1;

  typedef struct packed {
    logic valid;
    logic head;
    logic tail;
    cld_route_t route;
    tag_t tag;
  } entry_t;

  entry_t    [NumPorts-1:0][NumVcs-1:0][Entries-1:0] stream;
  logic      [NumPorts-1:0][NumVcs-1:0]              head_unsent;
  logic      [NumPorts-1:0][NumVcs-1:0]              frame_bad;
  logic      [NumPorts-1:0][NumVcs-1:0]              holder_bad;
  logic      [NumPorts-1:0][NumVcs-1:0]              chain_bad;
  logic      [NumPorts-1:0]                          switch_bad;

  // Tell whether a head of class rsp to dst may take output VC w on port o
  function automatic logic permits(cld_table_entry_t entry, cld_endpoint_t dst, int o,
                                   cld_vc_t w);
    cld_route_t here;
    logic       at_dest;
    at_dest = dst.node == cld_node_t'(NODE);
    here = route_at(entry, dst, cld_node_t'(NODE), w >= VcRspEscape);
    return forwards(here, at_dest, Present, Ejection, RouterLinks) &&
        port_permitted(here, o, w == VcReqAdaptive || w == VcRspAdaptive, at_dest) &&
        w < cld_vc_t'(NumVcs);
  endfunction

  // Tell whether output VC w is of a kind input VC v may take
  function automatic logic kind_fits(int v, cld_vc_t w);
    if (v == int'(VcReqAdaptive) || v == int'(VcRspAdaptive)) begin
      return w == cld_vc_t'(v) || w == cld_vc_t'(v - 1);
    end
    return w == cld_vc_t'(v);
  endfunction

  // Give the route the input stage stores beside a head
  function automatic cld_route_t stored_route(cld_endpoint_t dst, logic rsp);
    cld_route_t route;
    route = route_at(table_view[dst.node], dst, cld_node_t'(NODE), rsp);
    route.unroutable = !forwards(route, dst.node == cld_node_t'(NODE), Present, Ejection, RouterLinks);
    return route;
  endfunction

  // Give the route the lookahead puts on a head leaving by port o
  function automatic cld_route_t next_route(cld_endpoint_t dst, int o, logic rsp);
    if (o < NumDirs && RouterLinks[o%NumDirs]) begin
      return route_at(copy_view[o%NumDirs][dst.node], dst, cld_node_t'(neighbour(CFG, NODE, o)),
                      rsp);
    end
    return '0;
  endfunction

  // Line up the flits of every input VC, oldest first
  // A pending flit sits at the read slot but has already left as far as stage 1 sees, so
  // the line starts one slot later.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_stream
    always_comb begin
      logic [           1:0] read_index;
      logic [LevelWidth-1:0] queued;
      for (int v = 0; v < NumVcs; v++) begin
        read_index = '0;
        for (int slot = 0; slot < VcDepth; slot++) begin
          if (view_read_slot[p][v][slot]) read_index = 2'(slot);
        end
        read_index += 2'(view_pending[p][v]);
        queued = LevelWidth'(view_level[p][v]) - LevelWidth'(view_pending[p][v]);
        for (int k = 0; k < Entries; k++) begin
          narrow_flit_t flit;
          logic [1:0]   slot;
          slot = read_index + 2'(k);
          flit = view_storage[p][v][slot];
          stream[p][v][k].valid = k < queued;
          if (k == queued) begin
            flit = view_in_data[p];
            flit.head = view_in_head[p];
            flit.tail = view_in_tail[p];
            stream[p][v][k].valid = view_in_valid[p] &&
                view_in_vc[p] == cld_vc_t'(v);
          end
          stream[p][v][k].head  = flit.head;
          stream[p][v][k].tail  = flit.tail;
          stream[p][v][k].route = flit.route;
          stream[p][v][k].tag   = tag_t'(flit.payload);
        end
      end
    end
  end

  // Check the framing of every input VC against its state
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        entry_t front;
        logic   open;
        logic   idle_vc;
        front = stream[p][v][0];
        idle_vc = !view_active[p][v] && !view_sink[p][v];
        head_unsent[p][v] = front.valid && front.head;
        frame_bad[p][v] = front.valid && (idle_vc ? !front.head : view_sink[p][v] && front.head);
        open = !idle_vc;
        for (int k = 0; k < Entries; k++) begin
          if (stream[p][v][k].valid) begin
            if (k > 0) begin
              frame_bad[p][v] |= !stream[p][v][k-1].valid ||
                  stream[p][v][k].head != stream[p][v][k-1].tail;
            end
            if (stream[p][v][k].head) begin
              frame_bad[p][v] |= !same_route(stream[p][v][k].route,
                  stored_route(stream[p][v][k].tag.dst, v >= int'(VcRspEscape)));
            end
            open = !stream[p][v][k].tail;
          end
        end
        frame_bad[p][v] |= open != up_open[p][v];

        // An active VC holds a permitted output VC of its kind
        holder_bad[p][v] = view_active[p][v] &&
            (!view_busy[view_out_port[p][v]][view_out_vc[p][v]] ||
             !kind_fits(v, view_out_vc[p][v]) ||
             (head_unsent[p][v] && !permits(table_view[front.tag.dst.node], front.tag.dst,
                                            int'(view_out_port[p][v]), view_out_vc[p][v])));
      end
    end
  end

  // Check every output VC from its downstream buffer back to its holder
  always_comb begin
    switch_bad = '0;
    for (int o = 0; o < NumPorts; o++) begin
      for (int w = 0; w < NumVcs; w++) begin
        int   holders;
        logic unsent;
        logic open;
        holders = 0;
        unsent = 1'b0;
        for (int p = 0; p < NumPorts; p++) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (view_active[p][v] && view_out_port[p][v] == cld_port_t'(o) &&
                view_out_vc[p][v] == cld_vc_t'(w)) begin
              holders++;
              unsent |= head_unsent[p][v];
            end
          end
        end
        chain_bad[o][w] = holders != int'(view_busy[o][w]);

        open = down_open[o][w];
        if (view_out_valid[o] && view_out_vc_q[o] == cld_vc_t'(w)) begin
          chain_bad[o][w] |= view_out_head[o] == open;
          open = !view_out_tail[o];
        end
        for (int p = 0; p < NumPorts; p++) begin
          narrow_flit_t flit;
          tag_t         tag;
          flit = view_switch[p];
          tag  = tag_t'(flit.payload);
          if (view_select[o][p] && flit.vc == cld_vc_t'(w)) begin
            chain_bad[o][w] |= flit.head == open;
            open = !flit.tail;
            if (flit.head) begin
              switch_bad[p] |= !permits(table_view[tag.dst.node], tag.dst, o, flit.vc) ||
                  !same_route(view_next_route[p], next_route(tag.dst, o, flit.vc >= VcRspEscape));
            end
          end
        end
        chain_bad[o][w] |= open != (view_busy[o][w] && !unsent) || open != va_open[o][w];
      end
    end
  end

  // Keep the counters of the lemma modules equal to those of the harness, which count the
  // same flits
  logic link_bad;

  always_comb begin
    link_bad = rt_ranked != ranked_q;
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        link_bad |= iu_up_open[p][v] != up_open[p][v] || iu_up_flits[p][v] != up_flits_q[p][v] ||
            LevelWidth'(iu_up_level[p][v]) != up_level[p][v];
      end
    end
  end

  // Count the heads the allocator still sees unreported on each adaptive VC to a router as
  // those arrived unreported downstream and those between the switch and the link
  logic [NumPorts-1:0][NumClasses-1:0] unreported_bad;

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      for (int c = 0; c < NumClasses; c++) begin
        int unsigned     a;
        logic            link;
        logic [1:0]      heads;
        a = c * ClassVcs + 1;
        link = o < NumDirs && RouterLinks[o%NumDirs];
        heads = 2'(down_unreported_q[o][c]) +
            2'(view_out_valid[o] && view_out_vc_q[o] == cld_vc_t'(a) && view_out_head[o]);
        for (int p = 0; p < NumPorts; p++) begin
          heads += 2'(view_select[o][p] && view_switch[p].vc == cld_vc_t'(a) &&
                      view_switch[p].head);
        end
        unreported_bad[o][c] = link ? va_unreported[o][a] != heads :
            down_unreported_q[o][c] || va_unreported[o][a] != '0;
      end
    end
  end

  // Place the flits of the tracked packet in the router, oldest first
  // The flits that have entered and not left sit in order in the output register, in the
  // switch stage and in the input VC of the tracked head, each with its place in the packet,
  // all that have left the input VC go the way of the head, and no other flit sits between
  // its head and its tail.
  logic track_place_bad;

  always_comb begin
    logic [SeqWidth-1:0] next;
    logic                known;
    logic                started;
    logic                open;
    cld_port_t           way_port;
    cld_vc_t             way_vc;
    logic                unpopped;

    track_place_bad = 1'b0;
    next = track_sunk_q ? track_sunk_out_q : track_out_q;
    known = track_out_q != '0;
    started = next != '0;
    way_port = track_out_port_q;
    way_vc = track_out_vc_q;
    unpopped = 1'b0;

    // Check the output registers
    open = track_on_q && started && !(track_in_done_q && next == track_in_q);
    for (int o = 0; o < NumPorts; o++) begin
      tag_t tag;
      tag = tag_t'(out_flit[o].payload);
      track_place_bad |= out_flit[o].valid && !tag.tracked && open && known &&
          cld_port_t'(o) == way_port && out_flit[o].vc == way_vc;
      if (out_flit[o].valid && tag.tracked) begin
        track_place_bad |= !track_on_q || track_sunk_q || tag.seq != next ||
            out_flit[o].head != (tag.seq == '0) ||
            out_flit[o].tail != (track_in_done_q && tag.seq == track_in_q - 1'b1);
        if (!known) begin
          way_port = cld_port_t'(o);
          way_vc = out_flit[o].vc;
        end
        track_place_bad |= cld_port_t'(o) != way_port || out_flit[o].vc != way_vc;
        known = 1'b1;
        started = 1'b1;
        next += 1'b1;
      end
    end

    // Check the switch stage
    open = track_on_q && started && !(track_in_done_q && next == track_in_q);
    for (int p = 0; p < NumPorts; p++) begin
      tag_t tag;
      tag = tag_t'(view_switch[p].payload);
      for (int o = 0; o < NumPorts; o++) begin
        track_place_bad |= view_switch[p].valid && !tag.tracked && open && known &&
            view_select[o][p] && cld_port_t'(o) == way_port && view_switch[p].vc == way_vc;
      end
      track_place_bad |= view_switch[p].valid && !tag.tracked && open && track_sunk_q &&
          cld_port_t'(p) == track_port_q && view_return[p].vc == track_vc_q;
      if (view_switch[p].valid && tag.tracked) begin
        logic      selected;
        cld_port_t to;
        selected = 1'b0;
        to = '0;
        for (int o = 0; o < NumPorts; o++) begin
          if (view_select[o][p]) begin
            selected = 1'b1;
            to = cld_port_t'(o);
          end
        end
        track_place_bad |= !track_on_q || cld_port_t'(p) != track_port_q ||
            view_return[p].vc != track_vc_q || selected == track_sunk_q ||
            view_switch[p].head != (tag.seq == '0) ||
            view_switch[p].tail != (track_in_done_q && tag.seq == track_in_q - 1'b1) ||
            tag.seq != next;
        started = 1'b1;
        next += 1'b1;
        if (selected) begin
          if (!known) begin
            way_port = to;
            way_vc = view_switch[p].vc;
          end
          track_place_bad |= to != way_port || view_switch[p].vc != way_vc;
          known = 1'b1;
        end
      end
    end

    // Check the input VCs
    open = track_on_q && started && !(track_in_done_q && next == track_in_q);
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int k = 0; k < Entries; k++) begin
          entry_t entry;
          entry = stream[p][v][k];
          if (cld_port_t'(p) == track_port_q && cld_vc_t'(v) == track_vc_q) begin
            track_place_bad |= entry.valid && !entry.tag.tracked && open;
            if (entry.valid && entry.tag.tracked) begin
              open = !entry.tail;
            end
          end
          if (entry.valid && entry.tag.tracked) begin
            track_place_bad |= !track_on_q || cld_port_t'(p) != track_port_q ||
                cld_vc_t'(v) != track_vc_q || entry.head != (entry.tag.seq == '0) ||
                entry.tail != (track_in_done_q && entry.tag.seq == track_in_q - 1'b1) ||
                (entry.head && entry.tag.dst != track_dst_q);
            track_place_bad |= entry.tag.seq != next;
            next += 1'b1;
            unpopped = 1'b1;
          end
        end
      end
    end

    // Account for every flit in, and hold the way of the head while flits wait behind it
    if (track_on_q) begin
      track_place_bad |= next != track_in_q;
    end
    if (track_on_q && !track_sunk_q) begin
      track_place_bad |= track_sunk_out_q != '0 || track_out_q > track_in_q;
      if (known && unpopped) begin
        track_place_bad |= !view_active[track_port_q][track_vc_q] ||
            view_out_port[track_port_q][track_vc_q] != way_port ||
            view_out_vc[track_port_q][track_vc_q] != way_vc;
      end
    end
    if (track_on_q && track_sunk_q) begin
      track_place_bad |= track_out_q != '0;
    end
    track_place_bad |= !track_on_q && (track_in_q != '0 || track_out_q != '0 ||
                                       track_sunk_out_q != '0 || track_in_done_q);

    // Count the flits of every open packet upstream from its head
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < NumVcs; v++) begin
        track_place_bad |= up_open[p][v] ? up_flits_q[p][v] == '0 ||
                                          up_flits_q[p][v] > 3'(MaxPacketFlits - 1) :
                                          up_flits_q[p][v] != '0;
      end
    end

    // Keep the packet open upstream until its tail has entered
    track_place_bad |= track_on_q && (track_in_q == '0 || track_in_q > SeqWidth'(TRACK_FLITS) ||
                                      (track_in_q == SeqWidth'(TRACK_FLITS) && !track_in_done_q));
    if (track_on_q && !track_in_done_q) begin
      track_place_bad |= !up_open[track_port_q][track_vc_q] ||
          up_flits_q[track_port_q][track_vc_q] != 3'(track_in_q);
    end
    track_place_bad |= track_in_done_q && !track_on_q;
  end

`ifdef FORMAL
  // Hold reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // Check the table layout that the proof script slices
  localparam int unsigned EntryWidth = $bits(cld_table_entry_t);

  if (EntryWidth != 12 || MaxNodes != 64 || NODE != 25 || NEXT_NODE != 26 || FAR_NODE != 0)
  begin : gen_layout_check
    $fatal(1, "cld_router_formal: tables.ys ties off entries for another table layout");
  end

  // Keep the bus idle and aim heads at this node, its east neighbour and a far node.
  // The tables themselves are free constants, set by the proof script.
  always_comb begin
    assume (!cfg_req_i.valid);
    for (int p = 0; p < NumPorts; p++) begin
      assume (send_dst_i[p].node == cld_node_t'(NODE) || send_dst_i[p].node == cld_node_t'(NEXT_NODE) ||
              send_dst_i[p].node == cld_node_t'(FAR_NODE));
    end
  end

`ifdef COVER_REACH
  // Reach a full VC buffer that the tracked packet crosses whole
  logic track_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_full_q <= 1'b0;
    end else if (track_on_q && !track_in_done_q &&
                 view_level[track_port_q][track_vc_q] == InputLevelWidth'(VcDepth)) begin
      track_full_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      cover (track_full_q && track_done && !track_sunk_q && track_in_q == SeqWidth'(TRACK_FLITS) &&
             up_level[track_port_q][track_vc_q] == '0);
    end
  end
`endif

  // Proved properties, chosen per task
  always_comb begin
    if (started_q && rst_ni) begin
`ifdef CHECK_CREDIT
      assert (credit_spare == '0);
      assert (credit_high == '0);
      assert (overflow == '0);
      assert (vc_range == '0);
      assert (grant_held == '0);
`endif
`ifdef ASSUME_CREDIT
      // Take the credit properties and their invariants as given, because the credit task proves
      // them for every reachable state
      assume (credit_spare == '0);
      assume (credit_high == '0);
      assume (overflow == '0);
      assume (vc_range == '0);
      assume (grant_held == '0);
      assume (input_count_bad == '0);
      assume (output_count_bad == '0);
      assume (slot_bad == '0);
      assume (input_register_bad == '0);
      assume (output_register_bad == '0);
      assume (!rank_bad);
`endif
`ifdef ASSUME_LEMMAS
      // Take the unit lemmas, which the unit proofs establish for every reachable state of
      // their environments
      assume (!env_kept_q || env_bad || !lemma_bad);
`endif
`ifdef CHECK_ENV
      assert (iu_env_bad == '0);
      assert (!va_env_bad);
      assert (!rt_env_bad);
      assert (env_kept_q);
      assert (!link_bad);
`endif
`ifdef ASSUME_ENV
      // Take the environment checks as given, because the frame task proves them
      assume (!env_bad);
      assume (env_kept_q);
`endif
`ifdef CHECK_FRAME
      assert (interleave == '0);
      assert (wrong_port == '0);
      assert (wrong_route == '0);
      assert (reuse_early == '0);
`endif
`ifdef CHECK_INVARIANTS
      assert (input_count_bad == '0);
      assert (output_count_bad == '0);
      assert (slot_bad == '0);
      assert (input_register_bad == '0);
      assert (output_register_bad == '0);
      assert (!rank_bad);
`endif
`ifdef CHECK_PACKET_INVARIANTS
      assert (frame_bad == '0);
      assert (holder_bad == '0);
      assert (chain_bad == '0);
      assert (switch_bad == '0);
      assert (unreported_bad == '0);
`endif
`ifdef CHECK_TRACK
      assert (track_bad == '0);
      assert (!track_twice);
      assert (dropped == '0);
`endif
`ifdef CHECK_PROGRESS
      assert (slow_grant == '0);
`endif
`ifdef CHECK_TRACK_INVARIANTS
      assert (!track_place_bad);
`endif
    end
  end
`endif

`ifndef SYNTHESIS
  // Same properties for simulation
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_spare == '0)
  else $error("cld_router_formal: credit returned upstream beyond buffer depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_high == '0)
  else $error("cld_router_formal: credit count or downstream level above buffer depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow == '0)
  else $error("cld_router_formal: flit sent to a full downstream VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) vc_range == '0)
  else $error("cld_router_formal: flit or credit on a VC that does not exist");

  assert property (@(posedge clk_i) disable iff (!rst_ni) interleave == '0)
  else $error("cld_router_formal: packets interleaved on an output VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_held == '0)
  else $error("cld_router_formal: output VC granted while held");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reuse_early == '0)
  else $error("cld_router_formal: adaptive head sent behind a head not yet reported");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wrong_port == '0)
  else $error("cld_router_formal: head left by a port its loaded entry does not name");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wrong_route == '0)
  else $error("cld_router_formal: head carries a route other than the next router's entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) track_bad == '0)
  else $error("cld_router_formal: tracked packet lost, repeated, reordered or interleaved");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !track_twice)
  else $error("cld_router_formal: tracked flit left by two ports at once");

  assert property (@(posedge clk_i) disable iff (!rst_ni) dropped == '0)
  else $error("cld_router_formal: flit taken from an input VC neither sent nor sunk");

  assert property (@(posedge clk_i) disable iff (!rst_ni) slow_grant == '0)
  else $error("cld_router_formal: head refused a ready output VC past the arbitration bound");

  // Induction invariants
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   input_count_bad == '0 && output_count_bad == '0 && slot_bad == '0 &&
                   input_register_bad == '0 && output_register_bad == '0 && !rank_bad)
  else $error("cld_router_formal: credit invariant broken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_bad == '0)
  else $error("cld_router_formal: input VC framing invariant broken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) holder_bad == '0 && chain_bad == '0)
  else $error("cld_router_formal: output VC holder invariant broken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) switch_bad == '0)
  else $error("cld_router_formal: switch register invariant broken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) unreported_bad == '0)
  else $error("cld_router_formal: unreported heads differ between allocator and links");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !track_place_bad)
  else $error("cld_router_formal: tracked packet flits out of place");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !env_bad && env_kept_q && !link_bad)
  else $error("cld_router_formal: unit driven outside the environment of its lemmas");
`endif

endmodule
