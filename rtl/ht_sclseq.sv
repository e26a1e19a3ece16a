module ht_sclseq
  import ht_pkg::*;
  import ht_scl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // pass control
    input logic               i_load,
    input logic [N_LOG_W-1:0] i_n_log,
    input logic               i_stop,

    // code tables, data one cycle after the address
    output logic         [   FRZ_ROW_W-1:0] o_frz_row,
    input  logic         [FRZ_ROW_BITS-1:0] i_frz_bits,
    output logic         [      ROLE_W-1:0] o_role_idx,
    input  role_window_t                    i_roles,
    output logic         [      NODE_W-1:0] o_node_idx,
    input  node_class_e                     i_node_class,

    // step in the issue stage
    output logic  o_step_valid,
    output logic  o_step_wait,
    output step_t o_step,
    input  logic  i_step_go,

    // node decoded whole, held from its read step until the next node
    output node_class_e                                 o_node_class,
    output logic        [      STAGE_W-1:0]             o_node_log,
    output logic        [       LEAF_W-1:0]             o_node_first,
    output logic        [       LEAF_W-1:0]             o_node_last,
    output logic                                        o_node_final,
    output logic        [NODE_BITS_MAX-1:0][ROLE_W-1:0] o_node_roles,
    output logic        [  NODE_BITS_W-1:0]             o_node_count
);

  localparam int WINDOW_W = $clog2(ROLE_WINDOW);
  localparam int FRZ_ROW_LOG = $clog2(FRZ_ROW_BITS);
  localparam int LOAD_CYCLES = 3;
  localparam int LOAD_CNT_W = $clog2(LOAD_CYCLES);
  localparam int FILL_DELAY = 2;
  localparam int RELOAD_DELAY = 3;

  typedef logic [STEP_CHUNK_W-1:0] chunk_table_t[2**STAGE_W];

  function automatic chunk_table_t last_chunks();
    chunk_table_t table_out;
    for (int k = 0; k < 2 ** STAGE_W; k++) begin
      table_out[k] = (k >= 1 && k <= NMAX_LOG) ? STEP_CHUNK_W'(step_chunks(k) - 1) : '0;
    end
    return table_out;
  endfunction

  localparam chunk_table_t LAST_CHUNK = last_chunks();

  // stage of the g step that opens leaf + 1
  function automatic logic [STAGE_W-1:0] g_stage(input logic [LEAF_W-1:0] leaf);
    logic [STAGE_W-1:0] ones;
    ones = '0;
    for (int b = LEAF_W - 1; b >= 0; b--) begin
      if (!leaf[b]) ones = STAGE_W'(b);
    end
    return ones + STAGE_W'(1);
  endfunction

  // table windows
  logic [LOAD_CNT_W-1:0] load_cnt_r;
  logic load_busy_r;
  logic [FRZ_ROW_W-1:0] frz_row_r;
  logic [FRZ_ROW_BITS-1:0] frz_cur_r;
  logic [FRZ_ROW_BITS-1:0] frz_nxt_r;
  logic [FILL_DELAY-1:0] frz_fill_r;
  logic [RELOAD_DELAY-1:0] frz_reload_r;
  logic [ROLE_W-1:0] role_idx_r;
  logic [ROLE_WINDOW-1:0][ROLE_W-1:0] role_cur_r;
  logic [ROLE_WINDOW-1:0][ROLE_W-1:0] role_nxt_r;
  logic [FILL_DELAY-1:0] role_fill_r;
  logic [K_W-1:0] info_r;

  // step registers
  logic step_valid_r;
  logic step_gap_r;
  logic step_wait_r;
  logic node_read_r;
  logic [STAGE_W-1:0] stage_r;
  step_op_e op_r;
  logic [STEP_CHUNK_W-1:0] chunk_r;
  logic [LEAF_W-1:0] leaf_r;
  logic [LEAF_W-1:0] leaf_last;

  // node taken whole
  node_class_e node_class_r;
  logic [STAGE_W-1:0] node_log_r;
  logic [LEAF_W-1:0] node_first_r;
  logic [LEAF_W-1:0] node_last_r;
  logic [NODE_BITS_MAX-1:0][ROLE_W-1:0] node_roles_r;
  logic [NODE_BITS_W-1:0] node_count_r;

  logic leaf_step;
  logic leaf_frozen;
  logic frz_shift;
  logic role_shift;
  logic take;
  logic [LEAF_W-1:0] take_last;
  logic [NODE_BITS_W-1:0] take_count;
  logic take_reload;
  logic [WINDOW_W:0] take_info_end;
  logic [2*ROLE_WINDOW-1:0][ROLE_W-1:0] role_pair;
  logic [LEAF_W:0] node_heap;

  assign leaf_last = LEAF_W'((1 << i_n_log) - 1);
  assign leaf_step = (stage_r == STAGE_W'(1)) && !node_read_r;
  assign leaf_frozen = frz_cur_r[leaf_r[FRZ_ROW_LOG-1:0]];

  // a node is taken in the gap after the step that wrote its llrs, whose class came back meanwhile
  assign take = step_valid_r && step_gap_r && !i_stop && node_whole(i_node_class, stage_r);
  assign take_last = leaf_r | ((LEAF_W'(1) << stage_r) - LEAF_W'(1));
  assign take_count = node_info_count(i_node_class, stage_r);
  assign take_reload = (stage_r > STAGE_W'(FRZ_ROW_LOG)) || (&take_last[FRZ_ROW_LOG-1:0]);
  assign take_info_end = (WINDOW_W + 1)'(info_r[WINDOW_W-1:0]) + (WINDOW_W + 1)'(take_count);
  assign role_pair = {role_nxt_r, role_cur_r};

  assign frz_shift = i_step_go && leaf_step && (&leaf_r[FRZ_ROW_LOG-1:0]);
  assign role_shift = (i_step_go && leaf_step && !leaf_frozen && (&info_r[WINDOW_W-1:0]))
      || (take && take_info_end[WINDOW_W]);

  // prologue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_busy_r <= 1'b0;
      load_cnt_r  <= '0;
    end else if (i_load) begin
      load_busy_r <= 1'b1;
      load_cnt_r  <= '0;
    end else if (load_busy_r) begin
      load_cnt_r <= load_cnt_r + LOAD_CNT_W'(1);
      if (load_cnt_r == LOAD_CNT_W'(LOAD_CYCLES - 1)) load_busy_r <= 1'b0;
    end
  end

  // frozen flags, sixteen leaves a row
  // a node that ends a row reloads both rows behind it rather than shifting, because a frozen
  // leaf that ended the row before it may have shifted two cycles earlier and left the next row
  // still in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frz_row_r <= '0;
      frz_cur_r <= '0;
      frz_nxt_r <= '0;
      frz_fill_r <= '0;
      frz_reload_r <= '0;
    end else begin
      frz_fill_r   <= {frz_fill_r[FILL_DELAY-2:0], frz_shift};
      frz_reload_r <= {frz_reload_r[RELOAD_DELAY-2:0], i_load || (take && take_reload)};
      if (i_load) begin
        frz_row_r <= '0;
      end else if (take && take_reload) begin
        frz_row_r <= FRZ_ROW_W'((take_last + LEAF_W'(1)) >> FRZ_ROW_LOG);
      end else if (frz_reload_r[0] || frz_shift) begin
        frz_row_r <= frz_row_r + FRZ_ROW_W'(1);
      end

      if (frz_reload_r[RELOAD_DELAY-2]) frz_cur_r <= i_frz_bits;
      else if (frz_shift) frz_cur_r <= frz_nxt_r;

      if (frz_reload_r[RELOAD_DELAY-1] || frz_fill_r[FILL_DELAY-1]) frz_nxt_r <= i_frz_bits;
    end
  end

  // roles, sixteen information leaves a window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      role_idx_r <= '0;
      role_cur_r <= '0;
      role_nxt_r <= '0;
      role_fill_r <= '0;
      info_r <= '0;
    end else begin
      role_fill_r <= {role_fill_r[FILL_DELAY-2:0], role_shift};
      if (i_load) begin
        role_idx_r <= '0;
      end else if ((load_busy_r && load_cnt_r == LOAD_CNT_W'(0)) || role_shift) begin
        role_idx_r <= role_idx_r + ROLE_W'(ROLE_WINDOW);
      end

      if (load_busy_r && load_cnt_r == LOAD_CNT_W'(1)) role_cur_r <= i_roles;
      else if (role_shift) role_cur_r <= role_nxt_r;

      if ((load_busy_r && load_cnt_r == LOAD_CNT_W'(2)) || role_fill_r[FILL_DELAY-1])
        role_nxt_r <= i_roles;

      if (i_load) info_r <= '0;
      else if (take) info_r <= info_r + K_W'(take_count);
      else if (i_step_go && leaf_step && !leaf_frozen) info_r <= info_r + K_W'(1);
    end
  end

  // node descriptor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      node_class_r <= NODE_GENERAL;
      node_log_r   <= '0;
      node_first_r <= '0;
      node_last_r  <= '0;
      node_roles_r <= '0;
      node_count_r <= '0;
    end else if (take) begin
      node_class_r <= i_node_class;
      node_log_r   <= stage_r;
      node_first_r <= leaf_r;
      node_last_r  <= take_last;
      node_count_r <= take_count;
      for (int j = 0; j < NODE_BITS_MAX; j++) begin
        node_roles_r[j] <= role_pair[(WINDOW_W+1)'(info_r[WINDOW_W-1:0])+(WINDOW_W+1)'(j)];
      end
    end
  end

  // tree walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
      step_gap_r <= 1'b0;
      step_wait_r <= 1'b0;
      node_read_r <= 1'b0;
      stage_r <= '0;
      op_r <= OP_F;
      chunk_r <= '0;
      leaf_r <= '0;
    end else if (i_stop) begin
      step_valid_r <= 1'b0;
      step_gap_r   <= 1'b0;
      step_wait_r  <= 1'b0;
      node_read_r  <= 1'b0;
    end else if (load_busy_r && load_cnt_r == 2'(LOAD_CYCLES - 1)) begin
      step_valid_r <= 1'b1;
      step_gap_r <= 1'b0;
      step_wait_r <= 1'b0;
      node_read_r <= 1'b0;
      stage_r <= STAGE_W'(i_n_log);
      op_r <= OP_F;
      chunk_r <= '0;
      leaf_r <= '0;
    end else if (i_step_go) begin
      step_wait_r <= 1'b0;
      if (chunk_r != LAST_CHUNK[stage_r]) begin
        chunk_r <= chunk_r + STEP_CHUNK_W'(1);
      end else if (node_read_r) begin
        // the step after a node waits until the core has decided it
        node_read_r <= 1'b0;
        if (node_last_r == leaf_last) begin
          step_valid_r <= 1'b0;
        end else begin
          stage_r <= g_stage(node_last_r);
          op_r <= OP_G;
          chunk_r <= '0;
          leaf_r <= node_last_r + LEAF_W'(1);
          step_wait_r <= 1'b1;
        end
      end else if (!leaf_step) begin
        // the next step reads what this one writes
        stage_r <= stage_r - STAGE_W'(1);
        op_r <= OP_F;
        chunk_r <= '0;
        step_gap_r <= 1'b1;
      end else if (leaf_r == leaf_last) begin
        step_valid_r <= 1'b0;
      end else begin
        stage_r <= g_stage(leaf_r);
        op_r <= OP_G;
        chunk_r <= '0;
        leaf_r <= leaf_r + LEAF_W'(1);
        step_wait_r <= !leaf_frozen;
      end
    end else begin
      step_gap_r <= 1'b0;
      if (take) node_read_r <= 1'b1;
    end
  end

  // heap index of the node the issued step writes, root 1
  assign node_heap = (LEAF_W + 1)'(1 << i_n_log) | (LEAF_W + 1)'(leaf_r);
  assign o_node_idx = (stage_r == '0) ? '0 : NODE_W'(node_heap >> (stage_r - STAGE_W'(1)));

  assign o_step_valid = step_valid_r && !step_gap_r;
  assign o_step_wait = step_wait_r;
  assign o_step = '{
          stage: stage_r,
          op: op_r,
          chunk: chunk_r,
          leaf: leaf_r,
          frozen: leaf_frozen,
          last: leaf_r == leaf_last,
          role: role_cur_r[info_r[WINDOW_W-1:0]],
          node: node_read_r
      };
  assign o_frz_row = frz_row_r;
  assign o_role_idx = role_idx_r;

  assign o_node_class = node_class_r;
  assign o_node_log = node_log_r;
  assign o_node_first = node_first_r;
  assign o_node_last = node_last_r;
  assign o_node_final = node_last_r == leaf_last;
  assign o_node_roles = node_roles_r;
  assign o_node_count = node_count_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step_go |-> o_step_valid);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step_valid |-> stage_r >= STAGE_W'(1) && stage_r <= STAGE_W'(i_n_log));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> !step_valid_r && !load_busy_r);

  // a node never starts at the root, and its read step reads the stage just written
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> stage_r < STAGE_W'(i_n_log)
          && (leaf_r & ((LEAF_W'(1) << stage_r) - LEAF_W'(1))) == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step_valid && node_read_r |-> op_r == OP_F && !step_wait_r);

  // windows are settled before they are read or shifted
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_step_valid && leaf_step |-> !frz_reload_r[0] && !frz_reload_r[1]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frz_shift |-> frz_fill_r == '0 && frz_reload_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) role_shift |-> role_fill_r == '0);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> role_fill_r == '0 && frz_reload_r == '0);
`endif

endmodule
