// ============================================================================
// lbp_vpu_checker.sv : bound assertions for lbp_vpu
// ============================================================================

module lbp_vpu_checker (
    clk,
    rst_n,
    host_cfg_flooding,
    sch_valid_out,
    sch_valid_wx,
    sch_valid_wb,
    plane_valid_out,
    plane_valid_wx,
    vpu_q8_cn1,
    vpu_hazard_hz,
    sweep_valid_sw0,
    sweep_op_sw0,
    post_all,
    bank_wb_en,
    bank_hz_set_pending,
    sw_en_sw3,
    upd_en_sw1,
    cap_en_sw1,
    push_cn1_q,
    queue_head_valid,
    sch_stall,
    sch_valid_hz,
    sch_ctl_hz,
    emem_bank_rd_en_hz,
    emem_bank_rd_entry_hz,
    wb_entry_q,
    wb_layered,
    sw_entry_sw3,
    sw_init_sw3,
    sch_valid_rx,
    sch_ctl_rx,
    plane_mark_out,
    emem_slot_valid_rx,
    slot_bank_rx_q,
    post_rx_q,
    sweep_step_sw0,
    field_all,
    best_all,
    cand_all,
    sel_flip,
    osd_apply_d,
    vpu_apply_sw3,
    vpu_key_sw1
);

`include "lbp_build.vh"
`include "lbp_defs.vh"

  localparam int PBANKS = LBP_PLANES * LBP_BANKS;
  localparam int MSGS_W = LBP_LANE_SLOTS * LBP_MSG_W;
  localparam int FIELD_W = LBP_D_INDEX_LSB + LBP_D_INDEX_W;
  localparam int POSITIONS = LBP_SWEEP_VARS;

  input logic clk;
  input logic rst_n;
  input logic host_cfg_flooding;
  input logic sch_valid_out;
  input logic sch_valid_wx;
  input logic sch_valid_wb;
  input logic [LBP_PLANES-1:0] plane_valid_out;
  input logic [LBP_PLANES-1:0] plane_valid_wx;
  input logic [MSGS_W-1:0] vpu_q8_cn1;
  input logic [LBP_PLANES-1:0] vpu_hazard_hz;
  input logic sweep_valid_sw0;
  input logic [LBP_SWEEP_OP_W-1:0] sweep_op_sw0;
  input logic [LBP_VARS*LBP_POST_W-1:0] post_all;
  input logic [PBANKS-1:0] bank_wb_en;
  input logic [PBANKS-1:0] bank_hz_set_pending;
  input logic [PBANKS-1:0] sw_en_sw3;
  input logic upd_en_sw1;
  input logic cap_en_sw1;
  input logic push_cn1_q;
  input logic [LBP_PLANES-1:0] queue_head_valid;
  input logic sch_stall;
  input logic sch_valid_hz;
  input logic [LBP_CTL_W-1:0] sch_ctl_hz;
  input logic [PBANKS-1:0] emem_bank_rd_en_hz;
  input logic [PBANKS*LBP_ENTRY_W-1:0] emem_bank_rd_entry_hz;
  input logic [PBANKS*LBP_ENTRY_W-1:0] wb_entry_q;
  input logic wb_layered;
  input logic [LBP_ENTRY_W-1:0] sw_entry_sw3;
  input logic sw_init_sw3;
  input logic sch_valid_rx;
  input logic [LBP_CTL_W-1:0] sch_ctl_rx;
  input logic [LBP_PLANES-1:0] plane_mark_out;
  input logic [LBP_LANE_SLOTS-1:0] emem_slot_valid_rx;
  input logic [LBP_LANE_SLOTS*LBP_BANK_W-1:0] slot_bank_rx_q;
  input logic [PBANKS*LBP_POST_W-1:0] post_rx_q;
  input logic [LBP_SWEEP_W-1:0] sweep_step_sw0;
  input logic [LBP_VARS*FIELD_W-1:0] field_all;
  input logic [LBP_VARS-1:0] best_all;
  input logic [LBP_VARS-1:0] cand_all;
  input logic sel_flip;
  input logic [LBP_OSD_COLS-1:0] osd_apply_d;
  input logic [POSITIONS-1:0] vpu_apply_sw3;
  input logic [POSITIONS*LBP_OSD_KEY_W-1:0] vpu_key_sw1;

  localparam int COLUMN_MAX = 12;
  localparam int NO_LAYER = -1;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic bit has_min_post(input logic [LBP_VARS*LBP_POST_W-1:0] posts);
    for (int index = 0; index < LBP_VARS; index++) begin
      if (posts[index*LBP_POST_W+:LBP_POST_W] == 12'h800) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit has_min_message(input logic [MSGS_W-1:0] word);
    for (int slot = 0; slot < LBP_LANE_SLOTS; slot++) begin
      if (word[slot*LBP_MSG_W+:LBP_MSG_W] == 8'h80) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A bank write is a WB write, a sweep write at SW3, an update step or a
  // capture
  function automatic bit bank_overload(input logic [PBANKS-1:0] wb, input logic [PBANKS-1:0] sweep,
                                       input logic update, input logic capture);
    for (int bank = 0; bank < PBANKS; bank++) begin
      if (int'(wb[bank]) + int'(sweep[bank]) + int'(update) + int'(capture) > 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Ranges
  // ==========================================================================
  // Posterior flops have no reset, so the range holds once an INIT sweep
  // has written every entry
  logic       init_seen;
  logic [3:0] since_init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen  <= 1'b0;
      since_init <= '0;
    end else if (sweep_valid_sw0 && sweep_op_sw0 == LBP_SWEEP_INIT) begin
      init_seen  <= 1'b1;
      since_init <= '0;
    end else if (since_init != 4'hF) begin
      since_init <= since_init + 4'd1;
    end
  end

  a_post_range : assert property (@(posedge clk) disable iff (!rst_n)
      init_seen && since_init > LBP_SWEEP_LAT |-> !has_min_post(post_all));
  a_q8_range : assert property (@(posedge clk) disable iff (!rst_n)
      !has_min_message(vpu_q8_cn1));

  // ==========================================================================
  // Bank writes
  // ==========================================================================
  a_bank_one_write : assert property (@(posedge clk) disable iff (!rst_n)
      !bank_overload(bank_wb_en, sw_en_sw3, upd_en_sw1, cap_en_sw1));
  a_wb_valid : assert property (@(posedge clk) disable iff (!rst_n)
      !sch_valid_wb |-> bank_wb_en == '0);

  // ==========================================================================
  // Flooding order has no interlock
  // ==========================================================================
  a_hazard_flooding : assert property (@(posedge clk) disable iff (!rst_n)
      host_cfg_flooding |-> vpu_hazard_hz == '0);
  a_pending_flooding : assert property (@(posedge clk) disable iff (!rst_n)
      host_cfg_flooding |-> bank_hz_set_pending == '0);

  // ==========================================================================
  // Layered interlock
  // ==========================================================================
  // Shadow of every entry's pending reads and the layer of its last read.
  // Layers are numbered by the LAYER_START groups that pass HZ.
  int        shadow_count [LBP_VARS];
  int        shadow_layer [LBP_VARS];
  int        layer_now;
  logic      hz_layered;
  logic      hz_pass;
  int        hz_layer;
  logic [LBP_PLANES-1:0] busy_plane;
  logic [PBANKS-1:0]     busy_bank;
  logic [PBANKS-1:0]     underflow_bank;
  logic [PBANKS-1:0]     overflow_bank;

  assign hz_layered = sch_valid_hz && sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] == LBP_MODE_ITER &&
      !sch_ctl_hz[LBP_CTL_FLOODING];
  assign hz_pass = hz_layered && !sch_stall;
  assign hz_layer = sch_ctl_hz[LBP_CTL_LAYER_START] ? layer_now + 1 : layer_now;

  function automatic int bank_var(input int pb, input logic [PBANKS*LBP_ENTRY_W-1:0] entries);
    return pb * LBP_ENTRIES + int'(entries[pb*LBP_ENTRY_W+:LBP_ENTRY_W]);
  endfunction

  // A bank is busy for the group at HZ when its entry has a read of another
  // layer waiting for its write
  always_comb begin
    busy_plane = '0;
    for (int pb = 0; pb < PBANKS; pb++) begin
      automatic int v = bank_var(pb, emem_bank_rd_entry_hz);
      busy_bank[pb] = hz_layered && emem_bank_rd_en_hz[pb] && shadow_count[v] != 0 &&
          shadow_layer[v] != hz_layer;
      if (busy_bank[pb]) busy_plane[pb/LBP_BANKS] = 1'b1;
      underflow_bank[pb] = bank_wb_en[pb] && wb_layered && shadow_count[bank_var(pb, wb_entry_q)] == 0;
      overflow_bank[pb] = bank_hz_set_pending[pb] && shadow_count[v] >= COLUMN_MAX &&
          !(bank_wb_en[pb] && wb_layered && bank_var(pb, wb_entry_q) == v);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_now <= 0;
      for (int v = 0; v < LBP_VARS; v++) begin
        shadow_count[v] <= 0;
        shadow_layer[v] <= NO_LAYER;
      end
    end else begin
      if (hz_pass) layer_now <= hz_layer;
      for (int pb = 0; pb < PBANKS; pb++) begin
        automatic int read_var = bank_var(pb, emem_bank_rd_entry_hz);
        automatic int write_var = bank_var(pb, wb_entry_q);
        automatic int sweep_var = pb * LBP_ENTRIES + int'(sw_entry_sw3);
        if (bank_hz_set_pending[pb]) begin
          shadow_layer[read_var] <= hz_layer;
        end
        if (sw_en_sw3[pb] && sw_init_sw3) begin
          shadow_count[sweep_var] <= 0;
          shadow_layer[sweep_var] <= NO_LAYER;
        end else if (bank_hz_set_pending[pb] && bank_wb_en[pb] && wb_layered &&
                     read_var == write_var) begin
          shadow_count[read_var] <= shadow_count[read_var];
        end else begin
          if (bank_hz_set_pending[pb]) shadow_count[read_var] <= shadow_count[read_var] + 1;
          if (bank_wb_en[pb] && wb_layered && shadow_count[write_var] > 0) begin
            shadow_count[write_var] <= shadow_count[write_var] - 1;
          end
        end
      end
    end
  end

  // Every layered group at HZ sees exactly the terms of its busy entries,
  // so no read waits on a free entry or on its own layer
  a_hazard_exact : assert property (@(posedge clk) disable iff (!rst_n)
      hz_layered && !host_cfg_flooding |-> vpu_hazard_hz == busy_plane);

  // A read passes a busy entry only against a raised term, which the
  // scheduler overrides only after it stopped the issue
  a_no_overtake : assert property (@(posedge clk) disable iff (!rst_n)
      hz_pass |-> (busy_plane & ~vpu_hazard_hz) == '0);
  a_read_layered : assert property (@(posedge clk) disable iff (!rst_n)
      bank_hz_set_pending != '0 |-> hz_pass);

  // Pending reads stay within the column weight, and every layered write
  // retires one
  a_count_underflow : assert property (@(posedge clk) disable iff (!rst_n)
      underflow_bank == '0);
  a_count_limit : assert property (@(posedge clk) disable iff (!rst_n)
      overflow_bank == '0);

  // Every issued segment is written before its pass ends, an aborted pass
  // included, so no read is left pending when a window starts
  function automatic bit any_pending();
    for (int v = 0; v < LBP_VARS; v++) begin
      if (shadow_count[v] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_count_drained : assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid_sw0 && sweep_op_sw0 == LBP_SWEEP_INIT |-> !any_pending());

  // ==========================================================================
  // Sweep requests
  // ==========================================================================
  a_sweep_op : assert property (@(posedge clk) disable iff (!rst_n)
      sweep_valid_sw0 |->
      sweep_op_sw0 inside {LBP_SWEEP_INIT, LBP_SWEEP_UPDATE, LBP_SWEEP_CAPTURE,
                           LBP_SWEEP_LEG_END, LBP_SWEEP_KEY, LBP_SWEEP_APPLY});

  // ==========================================================================
  // Plane copies of the OUT and WX valids
  // ==========================================================================
  // The valids are the scheduler's, taken from the design above this unit
  a_plane_out_copy : assert property (@(posedge clk) disable iff (!rst_n)
      plane_valid_out == {LBP_PLANES{sch_valid_out}});
  a_plane_wx_copy : assert property (@(posedge clk) disable iff (!rst_n)
      plane_valid_wx == {LBP_PLANES{sch_valid_wx}});

  // ==========================================================================
  // OUT queues
  // ==========================================================================
  // One count for the whole OUT stage and one for every plane queue, each
  // moved by that queue's own pop
  int queued;
  int plane_queued [LBP_PLANES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= 0;
      for (int plane = 0; plane < LBP_PLANES; plane++) plane_queued[plane] <= 0;
    end else begin
      queued <= queued + int'(push_cn1_q) - int'(sch_valid_out);
      for (int plane = 0; plane < LBP_PLANES; plane++) begin
        plane_queued[plane] <= plane_queued[plane] + int'(push_cn1_q) -
            int'(plane_valid_out[plane]);
      end
    end
  end

  function automatic bit planes_apart();
    for (int plane = 1; plane < LBP_PLANES; plane++) begin
      if (plane_queued[plane] != plane_queued[0]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit plane_pop_empty();
    for (int plane = 0; plane < LBP_PLANES; plane++) begin
      if (plane_valid_out[plane] && plane_queued[plane] == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit plane_push_full();
    for (int plane = 0; plane < LBP_PLANES; plane++) begin
      if (push_cn1_q && !plane_valid_out[plane] && plane_queued[plane] >= LBP_FLIGHT_DEPTH) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The plane queues move in step and show their heads together
  a_planes_in_step : assert property (@(posedge clk) disable iff (!rst_n) !planes_apart());
  a_plane_heads_together : assert property (@(posedge clk) disable iff (!rst_n)
      queue_head_valid == '0 || queue_head_valid == '1);

  a_pop_has_head : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_out |-> queue_head_valid == '1);
  a_pop_nonempty : assert property (@(posedge clk) disable iff (!rst_n)
      sch_valid_out |-> queued > 0);
  a_plane_pop_nonempty : assert property (@(posedge clk) disable iff (!rst_n)
      !plane_pop_empty());
  a_plane_push_room : assert property (@(posedge clk) disable iff (!rst_n)
      !plane_push_full());
  a_queue_depth : assert property (@(posedge clk) disable iff (!rst_n)
      queued <= LBP_FLIGHT_DEPTH);

  // Occupancy bound of the Lynton-BPD Microarchitecture, section 2.5. It
  // holds while every row group read since the queue was last empty has at
  // most LBP_MAX_ROW_SEGS segments and OUT has popped by the rule of
  // lbp_sched. A group is counted at HZ up to its GRP_LAST, or until nothing
  // waits between HZ and OUT, which a group cut short by a fatal stop reaches
  // without a GRP_LAST at HZ. The unit testbench of lbp_vpu pops with gaps,
  // so the rule is checked here and the bound applies only while it holds.
  localparam int OUT_BOUND = LBP_MAX_ROW_SEGS + 2;
  localparam int FN_DELAY = 4;

  logic hz_read;
  logic pop_expected;
  int   hz_waiting;
  int   group_run;
  int   group_next;
  int   closing [FN_DELAY];
  int   ready_model;
  logic long_group;
  logic pops_off;

  assign hz_read = sch_valid_hz && !sch_stall &&
      sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W] inside {LBP_MODE_ITER, LBP_MODE_MARK_NEAR,
                                                          LBP_MODE_MARK_FAR};
  assign group_next = (hz_waiting == 0 ? 0 : group_run) + 1;

  // A group reaches FN four cycles after its last segment passes HZ, and
  // OUT pops in every cycle in which a segment of a group past FN waits
  assign pop_expected = ready_model != 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hz_waiting  <= 0;
      group_run   <= 0;
      ready_model <= 0;
      long_group  <= 1'b0;
      pops_off    <= 1'b0;
      for (int stage = 0; stage < FN_DELAY; stage++) closing[stage] <= 0;
    end else begin
      hz_waiting <= hz_waiting + int'(hz_read) - int'(sch_valid_out);
      if (hz_read) begin
        group_run <= sch_ctl_hz[LBP_CTL_GRP_LAST] ? 0 : group_next;
      end
      closing[0] <= hz_read && sch_ctl_hz[LBP_CTL_GRP_LAST] ? group_next : 0;
      for (int stage = 1; stage < FN_DELAY; stage++) closing[stage] <= closing[stage-1];
      if (hz_waiting == 0) begin
        ready_model <= closing[FN_DELAY-1];
      end else begin
        ready_model <= ready_model + closing[FN_DELAY-1] - int'(sch_valid_out && pop_expected);
      end

      if (hz_read && group_next > LBP_MAX_ROW_SEGS) begin
        long_group <= 1'b1;
      end else if (hz_waiting == 0) begin
        long_group <= 1'b0;
      end
      if (sch_valid_out != pop_expected) begin
        pops_off <= 1'b1;
      end else if (hz_waiting == 0) begin
        pops_off <= 1'b0;
      end
    end
  end

  a_queue_bound : assert property (@(posedge clk) disable iff (!rst_n)
      !long_group && !pops_off |-> queued <= OUT_BOUND);

  // ==========================================================================
  // Post-processor passes
  // ==========================================================================
  // The OUT stage takes the pass kind from the last segment pushed, so a
  // segment of another kind never joins a queue that still holds one
  logic [LBP_CTL_MODE_W-1:0] rx_mode;
  logic                      rx_push;
  logic                      rx_mark;

  assign rx_mode = sch_ctl_rx[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W];
  assign rx_mark = rx_mode inside {LBP_MODE_MARK_NEAR, LBP_MODE_MARK_FAR};
  assign rx_push = sch_valid_rx && (rx_mode == LBP_MODE_ITER || rx_mark);

  a_osd_mark_kind_whole : assert property (@(posedge clk) disable iff (!rst_n)
      rx_push && (queued != 0 || push_cn1_q) |-> plane_mark_out == {LBP_PLANES{rx_mark}});
  a_osd_mark_planes : assert property (@(posedge clk) disable iff (!rst_n)
      plane_mark_out == '0 || plane_mark_out == '1);

  // A SCAN read returns {LOCAL, INDEX} of the entry on the low bits of the P
  // lane, and CN1 takes {0, LOCAL and slot valid, INDEX} of the slot's bank
  logic [LBP_CTL_MODE_W-1:0] hz_mode;
  logic [PBANKS-1:0]         scan_read;
  logic [PBANKS-1:0]         scan_read_q;
  logic [PBANKS*LBP_POST_W-1:0] scan_expect_q;
  logic                      scan_cn1_q;
  logic [MSGS_W-1:0]         cn1_expect_q;
  logic [PBANKS-1:0]         scan_read_bad;

  assign hz_mode = sch_ctl_hz[LBP_CTL_MODE_LSB+:LBP_CTL_MODE_W];

  always_comb begin
    for (int pb = 0; pb < PBANKS; pb++) begin
      scan_read[pb] = sch_valid_hz && !sch_stall && hz_mode == LBP_MODE_SCAN &&
          emem_bank_rd_en_hz[pb];
      scan_read_bad[pb] = scan_read_q[pb] &&
          post_rx_q[pb*LBP_POST_W+:LBP_POST_W] != scan_expect_q[pb*LBP_POST_W+:LBP_POST_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_read_q <= '0;
      scan_cn1_q  <= 1'b0;
    end else begin
      scan_read_q <= scan_read;
      scan_cn1_q  <= sch_valid_rx && rx_mode == LBP_MODE_SCAN;
    end
  end

  always_ff @(posedge clk) begin
    for (int pb = 0; pb < PBANKS; pb++) begin
      automatic int v = bank_var(pb, emem_bank_rd_entry_hz);
      automatic logic [FIELD_W-1:0] field = field_all[v*FIELD_W+:FIELD_W];
      scan_expect_q[pb*LBP_POST_W+:LBP_POST_W] <= LBP_POST_W'({
        field[LBP_D_LOCAL], field[LBP_D_INDEX_LSB+:LBP_D_INDEX_W]
      });
    end
    for (int slot = 0; slot < LBP_LANE_SLOTS; slot++) begin
      automatic int pb = (slot % LBP_SLOTS) * LBP_BANKS +
          int'(slot_bank_rx_q[slot*LBP_BANK_W+:LBP_BANK_W]);
      automatic logic [LBP_POST_W-1:0] word = post_rx_q[pb*LBP_POST_W+:LBP_POST_W];
      cn1_expect_q[slot*LBP_MSG_W+:LBP_MSG_W] <= {
        1'b0, word[LBP_D_INDEX_W] & emem_slot_valid_rx[slot], word[LBP_D_INDEX_W-1:0]
      };
    end
  end

  a_osd_scan_read : assert property (@(posedge clk) disable iff (!rst_n) scan_read_bad == '0);
  a_osd_scan_cn1 : assert property (@(posedge clk) disable iff (!rst_n)
      scan_cn1_q |-> vpu_q8_cn1 == cn1_expect_q);

  // KEY returns {FAR, NEAR, best, P} of every position one cycle after SW0,
  // and APPLY writes best XOR (LOCAL and d[INDEX]) into the non-best array
  // at SW3, as it shows on vpu_apply_sw3
  function automatic int position_var(input int position, input int step);
    return ((position / 8) * LBP_BANKS + (step / 16) * 8 + position % 8) * LBP_ENTRIES + step % 16;
  endfunction

  logic                   key_sw1_q;
  logic                   apply_sw1_q;
  logic                   apply_sw2_q;
  logic                   apply_sw3_q;
  logic                   apply_sw4_q;
  int                     step_sw1_q;
  int                     step_sw2_q;
  int                     step_sw3_q;
  int                     step_sw4_q;
  logic [POSITIONS-1:0]   local_sw2_q;
  logic [POSITIONS-1:0]   best_sw2_q;
  int                     index_sw2_q [POSITIONS];
  logic [POSITIONS-1:0]   apply_expect_q;
  logic [POSITIONS-1:0]   apply_seen_q;
  logic                   flip_sw3_q;
  logic [POSITIONS-1:0]   key_bad;
  logic [POSITIONS-1:0]   apply_write_bad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_sw1_q   <= 1'b0;
      apply_sw1_q <= 1'b0;
      apply_sw2_q <= 1'b0;
      apply_sw3_q <= 1'b0;
      apply_sw4_q <= 1'b0;
    end else begin
      key_sw1_q   <= sweep_valid_sw0 && sweep_op_sw0 == LBP_SWEEP_KEY;
      apply_sw1_q <= sweep_valid_sw0 && sweep_op_sw0 == LBP_SWEEP_APPLY;
      apply_sw2_q <= apply_sw1_q;
      apply_sw3_q <= apply_sw2_q;
      apply_sw4_q <= apply_sw3_q;
    end
  end

  always_ff @(posedge clk) begin
    step_sw1_q <= int'(sweep_step_sw0);
    step_sw2_q <= step_sw1_q;
    step_sw3_q <= step_sw2_q;
    step_sw4_q <= step_sw3_q;
    for (int position = 0; position < POSITIONS; position++) begin
      automatic int v = position_var(position, step_sw1_q);
      local_sw2_q[position] <= field_all[v*FIELD_W+LBP_D_LOCAL];
      index_sw2_q[position] <= int'(field_all[v*FIELD_W+LBP_D_INDEX_LSB+:LBP_D_INDEX_W]);
      best_sw2_q[position]  <= best_all[v];
      apply_expect_q[position] <= best_sw2_q[position] ^
          (local_sw2_q[position] & osd_apply_d[index_sw2_q[position]]);
    end
    apply_seen_q <= vpu_apply_sw3;
    flip_sw3_q   <= sel_flip;
  end

  always_comb begin
    for (int position = 0; position < POSITIONS; position++) begin
      automatic int v = position_var(position, step_sw1_q);
      automatic logic [FIELD_W-1:0] field = field_all[v*FIELD_W+:FIELD_W];
      key_bad[position] = key_sw1_q && vpu_key_sw1[position*LBP_OSD_KEY_W+:LBP_OSD_KEY_W] != {
        field[LBP_D_FAR], field[LBP_D_NEAR], best_all[v], post_all[v*LBP_POST_W+:LBP_POST_W]
      };
      apply_write_bad[position] = apply_sw4_q && !flip_sw3_q &&
          cand_all[position_var(position, step_sw4_q)] != apply_seen_q[position];
    end
  end

  a_osd_key_fields : assert property (@(posedge clk) disable iff (!rst_n) key_bad == '0);
  a_osd_apply_bit : assert property (@(posedge clk) disable iff (!rst_n)
      apply_sw3_q |-> vpu_apply_sw3 == apply_expect_q);
  a_osd_apply_write : assert property (@(posedge clk) disable iff (!rst_n)
      apply_write_bad == '0);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // A read that passes HZ while its entry has a read of the same layer
  // waiting, so two rows of one layer read the same variable
  logic shared_read;

  always_comb begin
    shared_read = 1'b0;
    for (int pb = 0; pb < PBANKS; pb++) begin
      automatic int v = bank_var(pb, emem_bank_rd_entry_hz);
      if (hz_pass && emem_bank_rd_en_hz[pb] && shadow_count[v] != 0 &&
          shadow_layer[v] == hz_layer) begin
        shared_read = 1'b1;
      end
    end
  end

  c_shared_read_one_layer : cover property (@(posedge clk) disable iff (!rst_n) shared_read);
  c_out_queue_max : cover property (@(posedge clk) disable iff (!rst_n)
      !long_group && !pops_off && queued == OUT_BOUND);

endmodule
