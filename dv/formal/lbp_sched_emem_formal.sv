// ============================================================================
// lbp_sched_emem_formal.sv : scheduler and edge memory under the interlock
// ============================================================================

// The posterior unit's interlock is rebuilt over an abstract table. Every
// segment address of the iteration section reads a fixed set of variables,
// and variable k (1 .. 7) is read by address a when bit a of k is set and
// the variable is present. These seven cover every way in which three
// addresses can share variables. Sections hold at most three addresses and
// caps are at most 2. Descriptors, segment words (and so bank conflicts)
// and check results are free. The store and route queue RAMs are stubs,
// because only their ports are checked. The hold and pass proofs leave the
// edge memory out and take a free bank conflict.
module lbp_sched_emem_formal (
    clk,
    rst_n,
    host_cfg_flooding,
    ctx_l_it,
    ctx_l_cm,
    leg_pass_req,
    leg_pass_mode,
    leg_pass_first_iter,
    leg_pass_cap,
    cmt_pass_req,
    ctx_desc_dec,
    ctx_seg_dec,
    cnp_r_out,
    chk_iter_fail,
    chk_iter_id,
    free_conflict
);

  `include "lbp_build.vh"
  `include "lbp_defs.vh"

  localparam int SECT_W = 9;
  localparam int ADDR_W = LBP_SEG_ADDR_W;
  localparam int CTL_W = LBP_CTL_W;
  localparam int CODE_W = LBP_ERR_CODE_W;
  localparam int CAP_W = LBP_CAP_W;
  localparam int ID_W = LBP_ITER_ID_W;
  localparam int COUNT_W = LBP_FLIGHT_W + 1;
  localparam int PTR_W = LBP_FLIGHT_W;
  localparam int FLIGHT = LBP_FLIGHT_DEPTH;
  localparam int TOTAL_W = 16;
  localparam int PBANKS = LBP_PLANES * LBP_BANKS;
  localparam int SEGS_W = LBP_LANES * LBP_SEG_W;
  localparam int MSGS_W = LBP_LANE_SLOTS * LBP_MSG_W;
  localparam int IT_MAX = 3;
  localparam int SEG_MAX = 6;
  localparam int CAP_MAX = 2;
  localparam int VARS = (1 << IT_MAX) - 1;
  localparam int HOLD_LIMIT = 9;

  input logic clk;
  input logic rst_n;
  input logic host_cfg_flooding;
  input logic [SECT_W-1:0] ctx_l_it;
  input logic [SECT_W-1:0] ctx_l_cm;
  input logic leg_pass_req;
  input logic [LBP_CTL_MODE_W-1:0] leg_pass_mode;
  input logic leg_pass_first_iter;
  input logic [CAP_W-1:0] leg_pass_cap;
  input logic cmt_pass_req;
  input logic [LBP_DESC_W-1:0] ctx_desc_dec;
  input logic [SEGS_W-1:0] ctx_seg_dec;
  input logic [MSGS_W-1:0] cnp_r_out;
  input logic chk_iter_fail;
  input logic [ID_W-1:0] chk_iter_id;
  input logic free_conflict;

  logic [LBP_PLANES-1:0] vpu_hazard_hz;
  logic sch_issue_free;
  logic sch_issue_decide;
  logic [ID_W-1:0] sch_issue_id;
  logic sch_ctx_rd_tf;
  logic [ADDR_W-1:0] sch_addr_tf;
  logic sch_stall_iter;
  logic sch_stall_scan;
  logic sch_stall;
  logic sch_pass_start;
  logic sch_valid_dec;
  logic [LBP_CTL_MODE_W-1:0] sch_mode_dec;
  logic [CTL_W-1:0] sch_ctl_dec;
  logic sch_valid_pc;
  logic [CTL_W-1:0] sch_ctl_pc;
  logic [ADDR_W-1:0] sch_addr_pc;
  logic sch_valid_hz;
  logic [CTL_W-1:0] sch_ctl_hz;
  logic [ADDR_W-1:0] sch_addr_hz;
  logic sch_valid_rx;
  logic [CTL_W-1:0] sch_ctl_rx;
  logic sch_valid_cn1;
  logic [CTL_W-1:0] sch_ctl_cn1;
  logic sch_valid_cn2;
  logic [CTL_W-1:0] sch_ctl_cn2;
  logic sch_valid_fn;
  logic [CTL_W-1:0] sch_ctl_fn;
  logic sch_valid_out_early;
  logic sch_valid_out;
  logic [CTL_W-1:0] sch_ctl_out;
  logic sch_valid_wx;
  logic [CTL_W-1:0] sch_ctl_wx;
  logic [ADDR_W-1:0] sch_addr_wx;
  logic sch_valid_wb;
  logic [CTL_W-1:0] sch_ctl_wb;
  logic [ADDR_W-1:0] sch_addr_wb;
  logic sch_busy;
  logic sch_pass_done;
  logic sch_pass_abort;
  logic [CODE_W-1:0] sch_abort_code;
  logic [CAP_W-1:0] sch_run_iters;
  logic sch_run_converged;
  logic sch_hold_cycle;

  logic emem_conflict;
  logic [PBANKS-1:0] emem_bank_rd_en_pc;
  logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_pc;
  logic [PBANKS-1:0] emem_bank_rd_en_hz;
  logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_hz;
  logic [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  logic [LBP_LANE_SLOTS*LBP_BANK_W-1:0] emem_slot_bank_hz;
  logic [MSGS_W-1:0] emem_r_rx;
  logic [PBANKS-1:0] emem_bank_wr_en_wx;
  logic [PBANKS*LBP_LANE_W-1:0] emem_bank_wr_lane_wx;
  logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_wr_entry_wx;

  lbp_sched dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_cfg_flooding  (host_cfg_flooding),
      .ctx_l_it           (ctx_l_it),
      .ctx_l_cm           (ctx_l_cm),
      .leg_pass_req       (leg_pass_req),
      .leg_pass_mode      (leg_pass_mode),
      .leg_pass_first_iter(leg_pass_first_iter),
      .leg_pass_cap       (leg_pass_cap),
      .leg_osd_active     (1'b0),
      .osd_pass_req       (1'b0),
      .osd_pass_mode      (LBP_MODE_ITER),
      .cmt_pass_req       (cmt_pass_req),
      .ctx_desc_dec       (ctx_desc_dec),
      .emem_conflict      (emem_conflict),
      .vpu_hazard_hz      (vpu_hazard_hz),
      .osd_hold_hz        (1'b0),
      .chk_iter_fail      (chk_iter_fail),
      .chk_iter_id        (chk_iter_id),
      .sch_issue_free     (sch_issue_free),
      .sch_issue_decide   (sch_issue_decide),
      .sch_issue_id       (sch_issue_id),
      .sch_addr_tf        (sch_addr_tf),
      .sch_stall_iter     (sch_stall_iter),
      .sch_stall_scan     (sch_stall_scan),
      .sch_pass_start     (sch_pass_start),
      .sch_valid_dec      (sch_valid_dec),
      .sch_mode_dec       (sch_mode_dec),
      .sch_valid_pc       (sch_valid_pc),
      .sch_ctl_pc         (sch_ctl_pc),
      .sch_addr_pc        (sch_addr_pc),
      .sch_valid_hz       (sch_valid_hz),
      .sch_ctl_hz         (sch_ctl_hz),
      .sch_valid_rx       (sch_valid_rx),
      .sch_ctl_rx         (sch_ctl_rx),
      .sch_valid_cn1      (sch_valid_cn1),
      .sch_ctl_cn1        (sch_ctl_cn1),
      .sch_valid_cn2      (sch_valid_cn2),
      .sch_ctl_cn2        (sch_ctl_cn2),
      .sch_valid_fn       (sch_valid_fn),
      .sch_ctl_fn         (sch_ctl_fn),
      .sch_valid_out_early(sch_valid_out_early),
      .sch_valid_out      (sch_valid_out),
      .sch_ctl_out        (sch_ctl_out),
      .sch_valid_wx       (sch_valid_wx),
      .sch_ctl_wx         (sch_ctl_wx),
      .sch_addr_wx        (sch_addr_wx),
      .sch_valid_wb       (sch_valid_wb),
      .sch_ctl_wb         (sch_ctl_wb),
      .sch_busy           (sch_busy),
      .sch_pass_done      (sch_pass_done),
      .sch_pass_abort     (sch_pass_abort),
      .sch_abort_code     (sch_abort_code),
      .sch_run_iters      (sch_run_iters),
      .sch_run_converged  (sch_run_converged),
      .sch_hold_cycle     (sch_hold_cycle)
  );

  // Stall and TF read as the other units form them, and the full DEC
  // control word from inside
  lbp_stall u_stall (
      .stall_iter(sch_stall_iter),
      .stall_scan(sch_stall_scan),
      .hazard    (vpu_hazard_hz),
      .scan_hold (1'b0),
      .stall     (sch_stall)
  );

  assign sch_ctx_rd_tf = (sch_issue_free || (sch_issue_decide && chk_iter_fail &&
                          chk_iter_id == sch_issue_id)) && !sch_stall;
  assign sch_ctl_dec = dut.sch_ctl_dec;

  // The scheduler keeps no HZ or WB address, so the harness rebuilds them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_addr_hz <= '0;
      sch_addr_wb <= '0;
    end else begin
      if (!sch_stall) sch_addr_hz <= sch_addr_pc;
      sch_addr_wb <= sch_addr_wx;
    end
  end

`ifdef NO_EDGE_MEM
  assign emem_conflict = sch_valid_pc && free_conflict;
`else
  lbp_edge_mem u_edge_mem (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sch_stall_iter       (sch_stall_iter),
      .sch_stall_scan       (sch_stall_scan),
      .vpu_hazard_hz        (vpu_hazard_hz),
      .osd_hold_hz          (1'b0),
      .sch_valid_dec        (sch_valid_dec),
      .sch_mode_dec         (sch_mode_dec),
      .sch_valid_pc         (sch_valid_pc),
      .sch_addr_pc          (sch_addr_pc),
      .sch_valid_hz         (sch_valid_hz),
      .sch_ctl_hz           (sch_ctl_hz),
      .sch_valid_out_early  (sch_valid_out_early),
      .sch_valid_out        (sch_valid_out),
      .sch_addr_wx          (sch_addr_wx),
      .sch_valid_wb         (sch_valid_wb),
      .ctx_seg_dec          (ctx_seg_dec),
      .cnp_r_out            (cnp_r_out),
      .emem_conflict        (emem_conflict),
      .emem_bank_rd_en_pc   (emem_bank_rd_en_pc),
      .emem_bank_rd_entry_pc(emem_bank_rd_entry_pc),
      .emem_bank_rd_en_hz   (emem_bank_rd_en_hz),
      .emem_bank_rd_entry_hz(emem_bank_rd_entry_hz),
      .emem_slot_bank_hz    (emem_slot_bank_hz),
      .emem_slot_valid_rx   (emem_slot_valid_rx),
      .emem_r_rx            (emem_r_rx),
      .emem_bank_wr_en_wx   (emem_bank_wr_en_wx),
      .emem_bank_wr_lane_wx (emem_bank_wr_lane_wx),
      .emem_bank_wr_entry_wx(emem_bank_wr_entry_wx)
  );
`endif

  // ==========================================================================
  // Neighbours
  // ==========================================================================
  // Reset in the first cycle only
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) assume (rst_n == started);

  // Requests: one at a time to an idle scheduler, sections fixed
  logic [SECT_W-1:0] l_it_fixed;
  logic [SECT_W-1:0] l_cm_fixed;
  logic flooding_fixed;

  always @(posedge clk) begin
    l_it_fixed     <= ctx_l_it;
    l_cm_fixed     <= ctx_l_cm;
    flooding_fixed <= host_cfg_flooding;
  end

  always @(*) begin
    assume (ctx_l_it >= 1 && ctx_l_it <= IT_MAX && 10'(ctx_l_it) + 10'(ctx_l_cm) <= SEG_MAX);
    assume (leg_pass_cap <= CAP_MAX);
    if (started) assume (ctx_l_it == l_it_fixed && ctx_l_cm == l_cm_fixed);
    if (started && sch_busy) assume (host_cfg_flooding == flooding_fixed);
    if (leg_pass_req || cmt_pass_req) assume (!sch_busy);
    assume (!(leg_pass_req && cmt_pass_req));
    if (leg_pass_req) assume (leg_pass_mode == LBP_MODE_ITER || leg_pass_mode == LBP_MODE_EVAL);
    if (cmt_pass_req) assume (ctx_l_cm != 0);
  end

  // This harness covers the leg and commit passes only. The post-processor
  // passes are left out by the request rule above, and this invariant keeps
  // their modes out of the induction as well.
  always @(posedge clk) begin
    if (rst_n) begin
      p_mode_legs : assert (dut.pass_mode_q == LBP_MODE_ITER || dut.pass_mode_q == LBP_MODE_EVAL ||
                            dut.pass_mode_q == LBP_MODE_OUTPUT);
    end
  end

  `include "lbp_sched_reference.svh"

  // Table: a register with a free initial value that never changes
  logic [VARS-1:0] table_vars;

  always @(posedge clk) table_vars <= table_vars;

  function automatic logic [VARS-1:0] vars_of(input logic [ADDR_W-1:0] addr);
    logic [VARS-1:0] found;
    for (int var_id = 1; var_id <= VARS; var_id++) begin
      found[var_id-1] = table_vars[var_id-1] && addr < IT_MAX && var_id[addr[1:0]];
    end
    return found;
  endfunction

  // Posterior unit: COUNT of a variable is the number of its reads whose
  // write has not landed, and OPEN is set once the layer at HZ has read it
  logic [COUNT_W-1:0] pending[IT_MAX];
  logic [VARS-1:0] open_vars = '0;
  logic [VARS-1:0] counted_vars;
  logic [VARS-1:0] hz_vars;
  logic [VARS-1:0] busy_vars;
  logic hz_layer_start;
  logic layered_read;
  logic layered_write;

  always @(*) begin
    counted_vars = '0;
    for (int addr = 0; addr < IT_MAX; addr++) begin
      if (pending[addr] != '0) counted_vars = counted_vars | vars_of(ADDR_W'(addr));
    end
  end

  assign hz_vars = vars_of(sch_addr_hz);
  assign hz_layer_start = sch_ctl_hz[LBP_CTL_LAYER_START];
  assign busy_vars = counted_vars & (hz_layer_start ? {VARS{1'b1}} : ~open_vars);
  assign vpu_hazard_hz = LBP_PLANES'(sch_valid_hz && sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER &&
                                     !sch_ctl_hz[LBP_CTL_FLOODING] && (hz_vars & busy_vars) != '0);

  assign layered_read = hz_read && !sch_ctl_hz[LBP_CTL_FLOODING];
  // The order proof of lbp_sched shows that WB carries the control word
  // read at HZ, so the write takes the order of the pass
  assign layered_write = sch_valid_wb && !dut.pass_flood_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_vars <= '0;
      for (int addr = 0; addr < IT_MAX; addr++) pending[addr] <= '0;
    end else begin
      if (layered_read) open_vars <= (hz_layer_start ? '0 : open_vars) | hz_vars;
      for (int addr = 0; addr < IT_MAX; addr++) begin
        pending[addr] <= pending[addr] + COUNT_W'(layered_read && sch_addr_hz == addr) -
            COUNT_W'(layered_write && sch_addr_wb == addr);
      end
    end
  end

`ifndef NO_EDGE_MEM
  // ==========================================================================
  // Message store
  // ==========================================================================
  // Writes not yet landed at each address, counted from the ITER read at HZ
  // to the store write
  logic [COUNT_W-1:0] store_pending[IT_MAX];
  logic store_write;
  logic [LBP_ITER_ADDR_W-1:0] store_write_addr;

  assign store_write = u_edge_mem.msg_lane_wr_en[0];
  assign store_write_addr = u_edge_mem.msg_lane_wr_addr[LBP_ITER_ADDR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int addr = 0; addr < IT_MAX; addr++) store_pending[addr] <= '0;
    end else begin
      for (int addr = 0; addr < IT_MAX; addr++) begin
        store_pending[addr] <= store_pending[addr] + COUNT_W'(hz_read && sch_addr_hz == addr) -
            COUNT_W'(store_write && store_write_addr == addr);
      end
    end
  end

`endif

  // ==========================================================================
  // Hold length
  // ==========================================================================
  logic [7:0] hold_cycles = '0;

  always @(posedge clk) hold_cycles <= sch_stall ? hold_cycles + 1'b1 : '0;

  // ==========================================================================
  // Properties
  // ==========================================================================
  // Outside a pass cut short by a stop, no store lane reads an address of a
  // segment with an edge while a read of that address has not been written
  // back. The write of the same cycle counts as landed, because the store
  // passes it to the read. After a stop the interlock is off by design, and
  // a segment without an edge has no message to protect.
`ifndef NO_EDGE_MEM
  for (genvar lane = 0; lane < LBP_LANES; lane++) begin : g_lane
    logic read;
    logic [LBP_ITER_ADDR_W-1:0] read_addr;
    logic [COUNT_W-1:0] read_pending;
    logic landing;

    assign read = u_edge_mem.msg_lane_rd_en[lane];
    assign read_addr = u_edge_mem.msg_lane_rd_addr[lane*LBP_ITER_ADDR_W+:LBP_ITER_ADDR_W];
    assign read_pending = store_pending[read_addr[1:0]];
    assign landing = store_write && store_write_addr == read_addr;

    always @(posedge clk) begin
      if (rst_n && read && !dut.pass_abort_q && vars_of(ADDR_W'(read_addr)) != '0) begin
        p_read_after_write : assert (read_addr < l_it_fixed &&
                                     read_pending == COUNT_W'(landing));
      end
    end
  end
`endif

  // A hold at HZ lasts at most HOLD_LIMIT cycles. This is the bound of the
  // Lynton-BPD Microarchitecture, section 5.7, for the formal size: the
  // awaited group reaches FN 3 cycles after the hold starts, at most two
  // older segments leave OUT first (L_IT - 1, because the read before the
  // awaited one at the same address has been written), and
  // 3 + 1 + 2 + 2 + 1 = 9.
`ifdef CHECK_HOLD
  always @(posedge clk) begin
    if (rst_n && sch_stall) p_hold_bound : assert (hold_cycles < 8'(HOLD_LIMIT));
  end
`endif

  // The pass length proof takes the hold bound, proved on its own, as given
`ifdef CHECK_PASS
  always @(posedge clk) begin
    if (rst_n && sch_stall) assume (hold_cycles < 8'(HOLD_LIMIT));
  end
`endif

  // ==========================================================================
  // Invariants that close the induction
  // ==========================================================================
  // In-flight ITER reads have consecutive addresses that end just before
  // hz_expected. layer_segs counts the youngest of them, read since the
  // last LAYER_START, and OPEN never names a variable of an older one.
  logic [COUNT_W-1:0] layer_segs = '0;
  logic [COUNT_W-1:0] in_flight;
  logic [COUNT_W-1:0] layered_flight;
  logic [COUNT_W-1:0] layer_limit;
  logic [9:0] sect_len;

  assign in_flight = iter_active ? segs_out + COUNT_W'(sch_valid_wx) + COUNT_W'(sch_valid_wb) :
      '0;
  assign layered_flight = dut.pass_flood_q ? '0 : in_flight;
  assign layer_limit = (hz_expected == '0) ? COUNT_W'(l_it_fixed) : COUNT_W'(hz_expected);
  assign sect_len = 10'(l_it_fixed);

  always @(posedge clk) begin
    if (!rst_n) begin
      layer_segs <= '0;
    end else if (layered_read && hz_layer_start) begin
      layer_segs <= COUNT_W'(1);
    end else begin
      layer_segs <= layer_segs + COUNT_W'(layered_read) -
          COUNT_W'(layered_write && layer_segs == layered_flight);
    end
  end

  // Reads of address addr among the youngest flight reads in flight
  function automatic logic [COUNT_W-1:0] reads_at(input int addr, input logic [COUNT_W-1:0] flight);
    logic [9:0] offset;
    logic [9:0] span;
    offset = (10'(hz_expected) + sect_len - 10'(1) - 10'(addr)) % sect_len;
    if (addr >= l_it_fixed || 10'(flight) <= offset) return '0;
    span = 10'(flight) - 10'(1) - offset;
    return COUNT_W'(span / sect_len + 10'(1));
  endfunction

  function automatic logic [ADDR_W-1:0] older_addr(input int step);
    return ADDR_W'((10'(hz_expected) + 10'(6) * sect_len - 10'(layer_segs) - 10'(step)) % sect_len);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      p_layer_segs : assert (layer_segs <= layered_flight && layer_segs <= layer_limit);
      if (sch_valid_dec && dut.ctl_dec_q[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER && dut.addr_dec_q == '0) begin
        p_start_dec : assert (dut.ctl_dec_q[LBP_CTL_LAYER_START]);
      end
      if (sch_valid_pc && sch_ctl_pc[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER && sch_addr_pc == '0) begin
        p_start_pc : assert (sch_ctl_pc[LBP_CTL_LAYER_START]);
      end
      if (sch_valid_hz && sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER && sch_addr_hz == '0) begin
        p_start_hz : assert (hz_layer_start);
      end
      if (active) begin
        p_flood_ctl : assert (
            (!sch_valid_dec || dut.ctl_dec_q[LBP_CTL_FLOODING] == dut.pass_flood_q) &&
            (!sch_valid_pc || sch_ctl_pc[LBP_CTL_FLOODING] == dut.pass_flood_q) &&
            (!sch_valid_hz || sch_ctl_hz[LBP_CTL_FLOODING] == dut.pass_flood_q));
      end
    end
  end

  for (genvar addr = 0; addr < IT_MAX; addr++) begin : g_addr
    always @(posedge clk) begin
      if (rst_n) begin
        p_pending : assert (pending[addr] == reads_at(addr, layered_flight));
`ifndef NO_EDGE_MEM
        p_store_pending : assert (store_pending[addr] == reads_at(addr, in_flight));
`endif
      end
    end
  end

  function automatic logic [ADDR_W-1:0] layer_addr(input int step);
    return ADDR_W'((10'(hz_expected) + 10'(6) * sect_len - 10'(step)) % sect_len);
  endfunction

  for (genvar step = 1; step <= IT_MAX; step++) begin : g_current
    logic [VARS-1:0] step_vars;

    assign step_vars = vars_of(layer_addr(step));

    always @(posedge clk) begin
      if (rst_n && step <= layer_segs) begin
        p_open_current : assert ((open_vars & step_vars) == step_vars);
      end
    end
  end

  for (genvar step = 1; step <= IT_MAX; step++) begin : g_older
    always @(posedge clk) begin
      if (rst_n && !dut.pass_abort_q && 8'(layer_segs) + 8'(step) <= 8'(layered_flight)) begin
        p_open_layer : assert ((open_vars & vars_of(older_addr(step))) == '0);
      end
    end
  end

  // Groups: the read before a LAYER_START closes its group, and a group in
  // the OUT queue that is still open holds only reads of the current layer
  // unless the read that closes it is still on its way to CN2
  logic [COUNT_W-1:0] stage_segs;
  logic [ADDR_W-1:0] youngest_addr;
  logic [CTL_W-1:0] youngest_ctl;
  logic youngest_closes;
  logic hz_pred_closes;
  logic pc_pred_closes;
  logic interlock_on;

  function automatic logic [CTL_W-1:0] ctl_at(input logic [COUNT_W-1:0] place);
    logic [COUNT_W-1:0] rx_end;
    logic [COUNT_W-1:0] cn1_end;
    rx_end  = COUNT_W'(sch_valid_rx);
    cn1_end = rx_end + COUNT_W'(sch_valid_cn1);
    if (place <= rx_end) return sch_ctl_rx;
    if (place <= cn1_end) return sch_ctl_cn1;
    if (place <= stage_segs) return sch_ctl_cn2;
    if (place <= stage_segs + queue_held) begin
      return dut.queue_ctl[PTR_W'(dut.queue_wr_q - PTR_W'(place - stage_segs))];
    end
    if (place == stage_segs + queue_held + 1'b1 && sch_valid_wx) return sch_ctl_wx;
    return sch_ctl_wb;
  endfunction

  assign stage_segs = COUNT_W'(sch_valid_rx) + COUNT_W'(sch_valid_cn1) + COUNT_W'(sch_valid_cn2);
  assign youngest_addr = (hz_expected == '0) ? end_addr : hz_expected - 1'b1;
  assign youngest_ctl = ctl_at(COUNT_W'(1));
  assign youngest_closes = layered_flight == '0 || youngest_ctl[LBP_CTL_GRP_LAST];
  assign hz_pred_closes = youngest_closes;
  assign pc_pred_closes = sch_valid_hz ? sch_ctl_hz[LBP_CTL_GRP_LAST] : youngest_closes;
  assign interlock_on = iter_active && !dut.pass_flood_q && !dut.pass_abort_q;

  always @(posedge clk) begin
    if (rst_n && iter_active) begin
      // Last address of the section
      if (sch_valid_dec && dut.addr_dec_q == end_addr) begin
        p_end_dec : assert (dut.ctl_dec_q[LBP_CTL_PASS_LAST]);
      end
      if (sch_valid_pc && sch_addr_pc == end_addr) p_end_pc : assert (sch_ctl_pc[LBP_CTL_GRP_LAST]);
      if (sch_valid_hz && sch_addr_hz == end_addr) p_end_hz : assert (sch_ctl_hz[LBP_CTL_GRP_LAST]);
    end
  end

  always @(posedge clk) begin
    if (rst_n && interlock_on) begin
      if (layered_flight != '0 && youngest_addr == end_addr) begin
        p_end_youngest : assert (youngest_closes);
      end

      // The read before a LAYER_START
      if (dut.layer_next_q) begin
        p_layer_next : assert (sch_valid_pc ? sch_ctl_pc[LBP_CTL_GRP_LAST] : pc_pred_closes);
      end
      if (sch_valid_dec) begin
        p_start_addr_dec : assert (dut.ctl_dec_q[LBP_CTL_LAYER_START] == (dut.addr_dec_q == '0));
        if (sch_ctl_dec[LBP_CTL_LAYER_START]) begin
          p_start_close_dec : assert (sch_valid_pc ? sch_ctl_pc[LBP_CTL_GRP_LAST] : pc_pred_closes);
        end
      end
      if (sch_valid_pc && sch_ctl_pc[LBP_CTL_LAYER_START]) begin
        p_start_close_pc : assert (pc_pred_closes);
      end
      if (sch_valid_hz && hz_layer_start) p_start_close_hz : assert (hz_pred_closes);
      if (layer_segs < layered_flight) begin
        p_layer_closed : assert (ctl_at(layer_segs + 1'b1)[LBP_CTL_GRP_LAST]);
        p_open_group : assert (layer_segs + 1'b1 <= stage_segs ||
                               layer_segs + 1'b1 > stage_segs + dut.group_segs_q);
      end
      if (queue_held != '0 && dut.group_segs_q != '0) begin
        p_open_tail : assert (!dut.queue_ctl[PTR_W'(dut.queue_wr_q - 1'b1)][LBP_CTL_GRP_LAST]);
      end
    end
  end

  for (genvar addr = 0; addr < IT_MAX; addr++) begin : g_once
    always @(posedge clk) begin
      if (rst_n && !dut.pass_abort_q && vars_of(ADDR_W'(addr)) != '0) begin
        p_pending_once : assert (pending[addr] <= 1);
      end
    end
  end

`ifndef NO_EDGE_MEM
  for (genvar lane = 0; lane < LBP_LANES; lane++) begin : g_copy
    always @(posedge clk) begin
      if (rst_n) begin
        p_read_copy : assert (u_edge_mem.g_store[lane].rd_addr_hz_q ==
                              sch_addr_hz[LBP_ITER_ADDR_W-1:0]);
        p_write_copy : assert (u_edge_mem.g_store[lane].wr_addr_wb_q ==
                               sch_addr_wb[LBP_ITER_ADDR_W-1:0]);
        p_valid_copy : assert (u_edge_mem.lane_valid_out[lane] == sch_valid_out &&
                               u_edge_mem.lane_valid_wx[lane] == sch_valid_wx);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) p_plane_copy : assert (u_edge_mem.plane_valid_wx == {LBP_PLANES{sch_valid_wx}});
  end

  // The store write enable takes the mode of the last segment at DEC, which
  // is that of the running pass once a segment of it has passed DEC
  always @(posedge clk) begin
    if (rst_n && active && (sch_valid_pc || sch_valid_hz || sch_valid_rx || sch_valid_cn1 ||
                            sch_valid_cn2 || queue_held != '0 || sch_valid_wx || sch_valid_wb)) begin
      p_store_mode : assert (u_edge_mem.store_iter_q == (dut.pass_mode_q == LBP_MODE_ITER));
    end
  end
`endif

`ifdef CHECK_PASS
  // ==========================================================================
  // Pass length
  // ==========================================================================
  // Every cycle of a pass issues at TF, holds at HZ, waits for the decision
  // of a layered run, or drains after the last issue. At the formal size no
  // more than 13 segments are in flight, so the flight limit never
  // throttles TF. The bound is the sum of
  //   issue  at most CAP x L_IT, and one more in    7
  //          the cycle of a stop
  //   holds  at most one per issued segment, each   7 x 9 = 63
  //          within the hold bound
  //   waits  at most 6 cycles per decided iteration 2 x 6 = 12
  //          end
  //   drain  3 (front) + 8 (RX to the pass end)     22
  //          + 11 older segments
  localparam int FLIGHT_LIMIT = 12;
  localparam int WAIT_LIMIT = 6;
  localparam int ISSUE_LIMIT = CAP_MAX * IT_MAX + 1;
  localparam int DRAIN_LIMIT = 3 + 8 + (FLIGHT_LIMIT - 1);
  localparam int PASS_LIMIT = ISSUE_LIMIT * (1 + HOLD_LIMIT) + CAP_MAX * WAIT_LIMIT + DRAIN_LIMIT;

  logic [7:0] pass_cycles = '0;
  logic [7:0] issue_cycles = '0;
  logic [7:0] stall_cycles = '0;
  logic [7:0] wait_cycles = '0;
  logic [7:0] drain_cycles = '0;
  logic [7:0] holds = '0;
  logic [7:0] hz_passes = '0;
  logic [7:0] iter_ends = '0;
  logic [7:0] wait_now = '0;
  logic waiting;
  logic draining;
  logic [7:0] front_segs;

  assign waiting = dut.iss_active_q && !sch_ctx_rd_tf && !sch_stall;
  assign draining = !dut.iss_active_q && !sch_stall;
  assign front_segs = 8'(sch_valid_dec) + 8'(sch_valid_pc) + 8'(sch_valid_hz);

  always @(posedge clk) begin
    if (!rst_n || !sch_busy) begin
      pass_cycles  <= '0;
      issue_cycles <= '0;
      stall_cycles <= '0;
      wait_cycles  <= '0;
      drain_cycles <= '0;
      holds        <= '0;
      hz_passes    <= '0;
      iter_ends    <= '0;
      wait_now     <= '0;
    end else begin
      pass_cycles  <= pass_cycles + 1'b1;
      issue_cycles <= issue_cycles + 8'(sch_ctx_rd_tf);
      stall_cycles <= stall_cycles + 8'(sch_stall);
      wait_cycles  <= wait_cycles + 8'(waiting);
      drain_cycles <= drain_cycles + 8'(draining);
      holds        <= holds + 8'(sch_stall && hold_cycles == '0);
      hz_passes    <= hz_passes + 8'(sch_valid_hz && !sch_stall);
      iter_ends    <= iter_ends + 8'(sch_ctx_rd_tf && dut.pass_run_q && dut.issue_last &&
                                     !dut.fatal_now);
      wait_now     <= sch_ctx_rd_tf ? '0 : wait_now + 8'(waiting);
    end
  end

  always @(posedge clk) begin
    if (rst_n && sch_busy) p_pass_bound : assert (pass_cycles < 8'(PASS_LIMIT));
  end

  // Invariants of the pass length
  function automatic logic [7:0] section_times(input logic [CAP_W-1:0] count);
    return (count == '0) ? '0 : (count == CAP_W'(1)) ? 8'(l_it_fixed) : 8'(2 * l_it_fixed);
  endfunction

  logic [ADDR_W-1:0] pass_base;
  logic [7:0] pass_len;
  logic [7:0] older_segs;
  logic [7:0] end_distance;
  logic [7:0] drain_left;

  assign pass_base = (dut.pass_mode_q == LBP_MODE_OUTPUT) ? ADDR_W'(l_it_fixed) : '0;
  assign pass_len = (dut.pass_mode_q == LBP_MODE_OUTPUT) ? 8'(l_cm_fixed) : 8'(l_it_fixed);
  assign older_segs = (front_segs != '0) ? front_segs - 1'b1 + 8'(segs_out) : 8'(segs_out) - 1'b1;

  // Distance of ITER_END from the decision while a layered run waits
  always @(*) begin
    if (sch_valid_dec) end_distance = 8'd6;
    else if (sch_valid_pc) end_distance = 8'd5;
    else if (sch_valid_hz) end_distance = 8'd4;
    else if (sch_valid_rx) end_distance = 8'd3;
    else if (dut.end_rx1_q) end_distance = 8'd2;
    else if (dut.end_rx2_q) end_distance = 8'd1;
    else end_distance = 8'd0;
  end

  // ITER_END segments from DEC to one cycle after RX, not yet counted by
  // the scheduler
  logic [7:0] ends_flight;

  assign ends_flight = 8'(sch_valid_dec && dut.ctl_dec_q[LBP_CTL_ITER_END]) +
      8'(sch_valid_pc && sch_ctl_pc[LBP_CTL_ITER_END]) +
      8'(sch_valid_hz && sch_ctl_hz[LBP_CTL_ITER_END]) +
      8'(sch_valid_rx && sch_ctl_rx[LBP_CTL_ITER_END]) + 8'(dut.end_rx1_q);

  // Once issue has stopped, the youngest segment closes its group, or the
  // marks of a stop are on their way
  logic youngest_closed;

  always @(*) begin
    if (sch_valid_dec) youngest_closed = dut.ctl_dec_q[LBP_CTL_PASS_LAST];
    else if (sch_valid_pc) youngest_closed = sch_ctl_pc[LBP_CTL_GRP_LAST];
    else if (sch_valid_hz) youngest_closed = sch_ctl_hz[LBP_CTL_GRP_LAST];
    else if (sch_valid_rx) youngest_closed = sch_ctl_rx[LBP_CTL_GRP_LAST];
    else if (sch_valid_cn1) youngest_closed = sch_ctl_cn1[LBP_CTL_GRP_LAST];
    else if (sch_valid_cn2) youngest_closed = sch_ctl_cn2[LBP_CTL_GRP_LAST];
    else youngest_closed = dut.group_segs_q == '0;
  end

  // Cycles left to the pass end once issue has stopped, from the youngest
  // segment
  always @(*) begin
    if (dut.pass_mode_q != LBP_MODE_ITER) begin
      if (sch_valid_dec) drain_left = 8'd7;
      else if (sch_valid_pc) drain_left = 8'd6;
      else if (sch_valid_hz) drain_left = 8'd5;
      else if (sch_valid_rx) drain_left = 8'd4;
      else if (dut.bit_retire_rx1_q) drain_left = 8'd3;
      else if (dut.bit_retire_rx2_q) drain_left = 8'd2;
      else drain_left = 8'd1;
    end else if (front_segs != '0) begin
      drain_left = (sch_valid_dec ? 8'd3 : sch_valid_pc ? 8'd2 : 8'd1) + 8'd8 + older_segs;
    end else if (stage_segs != '0) begin
      drain_left = (sch_valid_rx ? 8'd8 : sch_valid_cn1 ? 8'd7 : 8'd6) + older_segs;
    end else if (queue_held != '0) begin
      drain_left = (dut.valid_fn_q ? 8'd5 : dut.group_segs_q == '0 ? 8'd4 : 8'd6) + older_segs;
    end else if (sch_valid_wx) begin
      drain_left = 8'd3;
    end else if (sch_valid_wb) begin
      drain_left = 8'd2;
    end else begin
      drain_left = 8'd1;
    end
  end

  // Groups of the OUT queue: the open group holds no GRP_LAST, address
  // L_IT - 1 closes a group, and at most L_IT + 1 segments wait
  function automatic logic [ADDR_W-1:0] place_addr(input logic [COUNT_W-1:0] place);
    return ADDR_W'((10'(hz_expected) + 10'(64) * sect_len - 10'(place)) % sect_len);
  endfunction

  for (genvar place = 1; place <= IT_MAX + 3; place++) begin : g_place
    logic [CTL_W-1:0] place_ctl;
    logic in_open_group;

    assign place_ctl = ctl_at(COUNT_W'(place));
    assign in_open_group = place > stage_segs && place <= stage_segs + dut.group_segs_q;

    always @(posedge clk) begin
      if (rst_n && iter_active && place <= stage_segs + queue_held) begin
        if (place_addr(COUNT_W'(place)) == end_addr) begin
          p_end_closes : assert (place_ctl[LBP_CTL_GRP_LAST]);
        end
        if (in_open_group) p_group_open : assert (!place_ctl[LBP_CTL_GRP_LAST]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      p_abort_stop : assert (!dut.pass_abort_q || (!dut.iss_active_q && !dut.decide_q));
      if (dut.mark_now_q) p_mark_abort : assert (dut.pass_abort_q);
      if (dut.decide_q) begin
        p_decide : assert (dut.pass_run_q && dut.iss_active_q && dut.iss_addr_q == '0);
        p_decide_end : assert (sch_valid_dec ? dut.ctl_dec_q[LBP_CTL_ITER_END] :
                               sch_valid_pc ? sch_ctl_pc[LBP_CTL_ITER_END] :
                               sch_valid_hz ? sch_ctl_hz[LBP_CTL_ITER_END] :
                               sch_valid_rx ? sch_ctl_rx[LBP_CTL_ITER_END] :
                               dut.end_rx1_q || dut.end_rx2_q);
      end
      if (iter_active) begin
        p_group_size : assert (dut.group_segs_q < COUNT_W'(l_it_fixed) &&
                               (!dut.valid_fn_q || (dut.group_segs_q == '0 &&
                               dut.fn_segs_q <= COUNT_W'(l_it_fixed))) &&
                               ready_sum <= 8'(l_it_fixed) + 1'b1);
      end
      if (!sch_busy) p_pass_no_hold : assert (hold_cycles == '0);
      if (dut.pass_start_q) begin
        p_pass_idle : assert (hold_cycles == '0 && pass_cycles == '0 && issue_cycles == '0 &&
                              stall_cycles == '0 && wait_cycles == '0 && drain_cycles == '0 &&
                              holds == '0 && hz_passes == '0 && iter_ends == '0 && wait_now == '0 &&
                              dut.run_iters_q == CAP_W'(1));
      end
      p_hold_range : assert (hold_cycles <= HOLD_LIMIT && (hold_cycles == '0 || sch_valid_hz));
      p_flight_small : assert (dut.flight_count_q <= FLIGHT_LIMIT);
      if (sch_busy) begin
        p_pass_sum : assert (pass_cycles == issue_cycles + stall_cycles + wait_cycles +
                             drain_cycles);
        p_pass_stall : assert ((hold_cycles == '0 ||
                                (holds != '0 && stall_cycles >= hold_cycles)) &&
                               stall_cycles <= 8'(HOLD_LIMIT) * (holds - 8'(hold_cycles != '0)) +
                               hold_cycles);
        p_pass_holds : assert (holds <= hz_passes + 8'(hold_cycles != '0) &&
                               hz_passes <= issue_cycles && issue_cycles <= ISSUE_LIMIT &&
                               hz_passes + front_segs == issue_cycles);
        p_pass_run : assert (dut.run_iters_q >= CAP_W'(1) && dut.run_iters_q <= dut.run_cap_q &&
                             dut.run_cap_q <= CAP_W'(CAP_MAX));
        if (dut.pass_run_q) begin
          if (dut.decide_q) begin
            p_issue_run_wait : assert (issue_cycles == section_times(dut.run_iters_q));
          end else if (dut.iss_active_q && !dut.pass_start_q) begin
            p_issue_run : assert (ADDR_W'(issue_cycles) ==
                                  ADDR_W'(section_times(dut.run_iters_q - 1'b1)) + dut.iss_addr_q);
          end
          p_issue_run_max : assert (issue_cycles <= section_times(dut.run_iters_q) +
                                    8'(dut.pass_abort_q));
          p_iter_ends : assert (dut.decide_q ? iter_ends == 8'(dut.run_iters_q) :
                                dut.iss_active_q ? iter_ends + 1'b1 == 8'(dut.run_iters_q) :
                                iter_ends <= 8'(dut.run_iters_q));
          if (!dut.pass_abort_q) begin
            p_end_iters : assert (8'(dut.end_iters_q) + ends_flight == iter_ends);
          end
        end else begin
          if (dut.iss_active_q) begin
            p_issue_once : assert (ADDR_W'(issue_cycles) == dut.iss_addr_q - pass_base &&
                                   issue_cycles < pass_len);
          end
          p_issue_once_max : assert (issue_cycles <= pass_len && pass_len != '0 &&
                                     dut.iss_end_q == pass_base + ADDR_W'(pass_len) - 1'b1);
          p_no_run_wait : assert (!dut.decide_q && iter_ends == '0 && wait_cycles == '0);
        end
        if (dut.decide_q && dut.iss_active_q) begin
          p_wait_now : assert (wait_now + end_distance <= WAIT_LIMIT &&
                               wait_cycles + WAIT_LIMIT - wait_now <= WAIT_LIMIT * iter_ends);
        end else begin
          p_wait_total : assert (wait_cycles <= WAIT_LIMIT * iter_ends);
        end
        if (dut.iss_active_q) begin
          p_drain_none : assert (drain_cycles == '0);
        end else begin
          p_drain : assert (drain_cycles + drain_left <= DRAIN_LIMIT);
          if (dut.pass_mode_q == LBP_MODE_ITER) begin
            p_drain_closed : assert (youngest_closed || dut.mark_now_q);
          end
        end
      end
    end
  end
`endif

  // ==========================================================================
  // Cover points
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef NO_EDGE_MEM
      c_hold_longest : cover (sch_stall && hold_cycles == 8'(HOLD_LIMIT - 1));
`endif
`ifdef CHECK_PASS
      c_pass_drain_held : cover (sch_busy && !dut.iss_active_q && dut.pass_run_q && holds != '0 &&
                                 sch_valid_wb);
`endif
`ifndef NO_EDGE_MEM
      c_read_after_hold : cover (u_edge_mem.msg_lane_rd_en[0] && sch_hold_cycle &&
                                 store_pending[sch_addr_hz[1:0]] == '0 && sch_addr_hz == '0);
`endif
    end
  end

endmodule
