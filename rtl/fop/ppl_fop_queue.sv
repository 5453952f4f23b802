module ppl_fop_queue #(
    parameter ppl_pkg::ppl_cfg_t Cfg = ppl_pkg::PPL_CFG_PROD,
    parameter type req_hdr_t = ppl_pkg::fl_req_hdr_t,
    localparam int unsigned DataW = ppl_pkg::FL_DATA_W,
    localparam int unsigned ReqW = ppl_fop_pkg::FOP_REQ_W,
    localparam int unsigned ClassW = ppl_fop_pkg::FOP_CLASS_W,
    localparam int unsigned OpW = ppl_fop_pkg::FL_OP_W,
    localparam int unsigned Places = ppl_fop_pkg::FOP_PLACES,
    localparam int unsigned BlockW = ppl_pkg::SB_W,
    localparam int unsigned UnitW = ppl_pkg::UNIT_W,
    localparam int unsigned DiesPerChannel = Cfg.dies_per_channel,
    localparam int unsigned LocalW = ppl_fop_pkg::fop_local_w(Cfg.dies_per_channel),
    localparam int unsigned QueueDepth = Cfg.fop_queue_depth,
    localparam int unsigned Pool = ppl_fop_pkg::fop_pool_depth(DiesPerChannel, QueueDepth),
    localparam int unsigned DescW = $clog2(Pool),
    localparam int unsigned RamAddrW = 1 + UnitW + DescW
) (
    input logic clk,
    input logic rst_n,
    input logic dump_active,

    // intake beats, already granted, with a header take known from registers
    input logic in_valid,
    input logic in_start,
    input logic in_header,
    input logic [ReqW-1:0] in_requester,
    input logic [ClassW-1:0] in_cls,
    input logic [DataW-1:0] in_data,
    input logic in_last,
    output logic [DiesPerChannel-1:0] log_intake_room,
    output logic [DiesPerChannel-1:0] data_intake_room,

    // descriptor RAM writes: units of descriptor d at {0, d, unit}, its header at {1, 0, d}
    output logic ram_wr_en,
    output logic [RamAddrW-1:0] ram_wr_addr,
    output logic [DataW-1:0] ram_wr_data,

    // sequencer places
    input logic [DiesPerChannel-1:0] log_room,
    input logic [DiesPerChannel-1:0] data_room,
    input logic [DiesPerChannel-1:0][Places-1:0] erase_inflight,
    input logic [DiesPerChannel-1:0][Places-1:0][BlockW-1:0] inflight_block,

    // pick
    input logic issue_idle,
    output logic commit_valid,
    output logic [LocalW-1:0] commit_die,
    output logic [DescW-1:0] commit_desc,
    output logic [ReqW-1:0] commit_requester,
    output logic [ClassW-1:0] commit_cls,
    output logic [OpW-1:0] commit_op,
    output logic [BlockW-1:0] commit_block,
    output logic commit_data,
    output logic data_queued,

    // descriptor release after its last read
    input logic free_valid,
    input logic [DescW-1:0] free_desc
);

  localparam int unsigned Lists = ppl_fop_pkg::FOP_CLASSES;
  localparam int unsigned ListW = ClassW;
  localparam logic [ListW-1:0] EraseList = ListW'(ppl_pkg::FCLS_ERASE);
  localparam logic [ClassW-1:0] LogClass = ClassW'(ppl_pkg::FCLS_LOG);
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned ChanW = ppl_pkg::CHAN_W;

  if (Pool < 2 || QueueDepth < 2) begin : g_pool_check
    $error("ppl_fop_queue needs two descriptors per channel and two queue places per die");
  end

  // descriptor state
  logic [Pool-1:0] free_q;
  logic [Pool-1:0][LocalW-1:0] desc_die_q;
  logic [Pool-1:0][BlockW-1:0] desc_block_q;
  logic [Pool-1:0][ReqW-1:0] desc_requester_q;
  logic [Pool-1:0][ClassW-1:0] desc_cls_q;
  logic [Pool-1:0][OpW-1:0] desc_op_q;
  logic [Pool-1:0] desc_held_q;
  logic [Pool-1:0] desc_data_q;
  logic [Pool-1:0][DescW-1:0] desc_next_q;

  // per-die lists, one per class; the erase list also takes operations held behind an erase
  logic [DiesPerChannel-1:0][Lists-1:0][DescW-1:0] head_q;
  logic [DiesPerChannel-1:0][Lists-1:0][DescW-1:0] tail_q;
  logic [DiesPerChannel-1:0][Lists-1:0] nonempty_q;
  logic [DiesPerChannel-1:0][QueueCountW-1:0] die_count_q;

  // allocation
  logic [DescW-1:0] free_first;
  logic allocate;
  logic [LocalW-1:0] allocate_die;
  // only the die and the operation are needed at allocation
  /* verilator lint_off UNUSEDSIGNAL */
  req_hdr_t in_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    free_first = '0;
    for (int i = Pool - 1; i >= 0; i--) begin
      if (free_q[i]) begin
        free_first = DescW'(i);
      end
    end
  end

  assign in_hdr = req_hdr_t'(in_data);
  assign allocate = in_start;
  assign allocate_die = in_hdr.die[ChanW+:LocalW];

  // The last descriptor of the pool and the last place of each die queue are kept for log pages.
  // Room is registered from the next state, so intake ready needs no arithmetic.
  localparam int unsigned PoolCountW = $clog2(Pool + 1);

  logic [PoolCountW-1:0] free_count_q;
  logic [PoolCountW-1:0] free_count_next;
  logic [DiesPerChannel-1:0][QueueCountW-1:0] die_count_next;
  logic pool_one;
  logic pool_two;

  assign free_count_next = free_count_q + PoolCountW'(free_valid) - PoolCountW'(allocate);
  assign pool_one = free_count_next != '0;
  assign pool_two = free_count_next > PoolCountW'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= PoolCountW'(Pool);
    end else begin
      free_count_q <= free_count_next;
    end
  end

  for (genvar d = 0; d < DiesPerChannel; d++) begin : g_room
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        log_intake_room[d]  <= 1'b0;
        data_intake_room[d] <= 1'b0;
      end else begin
        log_intake_room[d]  <= pool_one && (die_count_next[d] < QueueCountW'(QueueDepth));
        data_intake_room[d] <= pool_two && (die_count_next[d] < QueueCountW'(QueueDepth - 1));
      end
    end
  end

  // intake stage
  logic stage_valid_q;
  logic stage_header_q;
  logic [ReqW-1:0] stage_requester_q;
  logic [ClassW-1:0] stage_cls_q;
  logic [DataW-1:0] stage_data_q;
  logic stage_last_q;
  logic [DescW-1:0] stage_desc_q;
  logic [UnitW-1:0] stage_unit_q;
  logic [DescW-1:0] current_desc_q;
  logic [UnitW-1:0] current_unit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_header_q <= 1'b0;
      stage_requester_q <= '0;
      stage_cls_q <= '0;
      stage_data_q <= '0;
      stage_last_q <= 1'b0;
      stage_desc_q <= '0;
      stage_unit_q <= '0;
      current_desc_q <= '0;
      current_unit_q <= '0;
    end else begin
      stage_valid_q <= in_valid;
      if (in_valid) begin
        stage_header_q <= in_header;
        stage_requester_q <= in_requester;
        stage_cls_q <= in_cls;
        stage_data_q <= in_data;
        stage_last_q <= in_last;
        stage_desc_q <= in_header ? free_first : current_desc_q;
        stage_unit_q <= current_unit_q;
        if (in_header) begin
          current_desc_q <= free_first;
          current_unit_q <= '0;
        end else begin
          current_unit_q <= current_unit_q + 1'b1;
        end
      end
    end
  end

  // header decode and erase match
  // the whole beat goes to the RAM, and only the routing fields are decoded
  /* verilator lint_off UNUSEDSIGNAL */
  req_hdr_t stage_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LocalW-1:0] stage_die;
  logic stage_is_erase;
  logic [Pool-1:0] queued_match;
  logic [Places-1:0] inflight_match;
  logic stage_held;
  logic [ListW-1:0] stage_list;
  logic [LocalW-1:0] current_die_q;
  logic [ListW-1:0] current_list_q;

  assign stage_hdr = req_hdr_t'(stage_data_q);
  assign stage_die = stage_hdr.die[ChanW+:LocalW];
  assign stage_is_erase = stage_hdr.op == ppl_pkg::FOP_ERASE;

  for (genvar i = 0; i < Pool; i++) begin : g_queued_match
    assign queued_match[i] = desc_held_q[i] && (desc_die_q[i] == stage_die) &&
        (desc_block_q[i] == stage_hdr.block);
  end

  for (genvar p = 0; p < Places; p++) begin : g_inflight_match
    assign inflight_match[p] = erase_inflight[stage_die][p] &&
        (inflight_block[stage_die][p] == stage_hdr.block);
  end

  // an operation on a block with an erase ahead of it waits in the erase list, in queue order
  assign stage_held = stage_is_erase || (queued_match != '0) || (inflight_match != '0);
  assign stage_list = stage_held ? EraseList : stage_cls_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_die_q  <= '0;
      current_list_q <= '0;
    end else if (stage_valid_q && stage_header_q) begin
      current_die_q  <= stage_die;
      current_list_q <= stage_list;
    end
  end

  // descriptor RAM writes
  assign ram_wr_en = stage_valid_q;
  assign ram_wr_addr = stage_header_q ?
      {1'b1, UnitW'(0), stage_desc_q} : {1'b0, stage_desc_q, stage_unit_q};
  assign ram_wr_data = stage_data_q;

  // linking at the last beat, so a pick never sees a partly written descriptor
  logic link_valid;
  logic [LocalW-1:0] link_die;
  logic [ListW-1:0] link_list;
  logic [DescW-1:0] link_desc;
  logic link_nonempty;
  logic [DescW-1:0] link_tail;

  assign link_valid = stage_valid_q && stage_last_q;
  assign link_die   = stage_header_q ? stage_die : current_die_q;
  assign link_list  = stage_header_q ? stage_list : current_list_q;
  assign link_desc  = stage_desc_q;
  always_comb begin
    link_nonempty = 1'b0;
    link_tail = '0;
    for (int k = 0; k < Lists; k++) begin
      if (link_list == ListW'(k)) begin
        link_nonempty = nonempty_q[link_die][k];
        link_tail = tail_q[link_die][k];
      end
    end
  end

  // pick, first stage: best class per die
  logic [DiesPerChannel-1:0] candidate_valid_q;
  logic [DiesPerChannel-1:0][ListW-1:0] candidate_list_q;
  logic [DiesPerChannel-1:0][DescW-1:0] candidate_desc_q;
  logic [DiesPerChannel-1:0] candidate_erase_q;

  for (genvar d = 0; d < DiesPerChannel; d++) begin : g_die_pick
    logic [DescW-1:0] erase_head;
    logic [Places-1:0] erase_blocked;
    logic erase_stopped;
    logic [Lists-1:0] eligible;
    logic pick_valid;
    logic [ListW-1:0] pick_list;
    logic [DescW-1:0] pick_desc;

    assign erase_head = head_q[d][EraseList];

    for (genvar p = 0; p < Places; p++) begin : g_blocked
      assign erase_blocked[p] = erase_inflight[d][p] &&
          (inflight_block[d][p] == desc_block_q[erase_head]);
    end

    // an erase at the head stays there for the rest of the dump, and so does its list
    assign erase_stopped = dump_active && (desc_op_q[erase_head] == ppl_pkg::FOP_ERASE);

    for (genvar k = 0; k < Lists; k++) begin : g_eligible
      if (k == int'(EraseList)) begin : g_erase
        assign eligible[k] = nonempty_q[d][k] && (erase_blocked == '0) && !erase_stopped &&
            ((desc_cls_q[erase_head] == LogClass) ? log_room[d] : data_room[d]);
      end else if (k == int'(LogClass)) begin : g_log
        assign eligible[k] = nonempty_q[d][k] && log_room[d];
      end else begin : g_data
        assign eligible[k] = nonempty_q[d][k] && data_room[d];
      end
    end

    always_comb begin
      pick_valid = 1'b0;
      pick_list  = '0;
      pick_desc  = '0;
      for (int k = Lists - 1; k >= 0; k--) begin
        if (eligible[k]) begin
          pick_valid = 1'b1;
          pick_list  = ListW'(k);
          pick_desc  = head_q[d][k];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        candidate_valid_q[d] <= 1'b0;
        candidate_list_q[d]  <= '0;
        candidate_desc_q[d]  <= '0;
        candidate_erase_q[d] <= 1'b0;
      end else begin
        candidate_valid_q[d] <= pick_valid;
        candidate_list_q[d] <= pick_list;
        candidate_desc_q[d] <= pick_desc;
        candidate_erase_q[d] <= (pick_list == EraseList) &&
            (desc_op_q[erase_head] == ppl_pkg::FOP_ERASE);
      end
    end
  end

  // pick, second stage: round robin among the dies of the channel
  logic [ListW-1:0] commit_list;
  logic [DescW-1:0] commit_next;
  logic [DiesPerChannel-1:0] candidate_ready;

  // An erase picked in the cycle before the dump starts is dropped here, because the first stage
  // sees dump_active a cycle too late for it.
  assign candidate_ready = dump_active ? (candidate_valid_q & ~candidate_erase_q) :
      candidate_valid_q;

  if (DiesPerChannel > 1) begin : g_die_arb
    ppl_rr_arb #(
        .N(DiesPerChannel)
    ) u_die_arb (
        .clk(clk),
        .rst_n(rst_n),
        .request(candidate_ready),
        .accept(commit_valid),
        .grant(),
        .grant_index(commit_die)
    );
  end else begin : g_one_die
    assign commit_die = '0;
  end

  assign commit_valid = issue_idle && (candidate_ready != '0);
  assign commit_list = candidate_list_q[commit_die];
  assign commit_desc = candidate_desc_q[commit_die];
  assign commit_requester = desc_requester_q[commit_desc];
  assign commit_cls = desc_cls_q[commit_desc];
  assign commit_op = desc_op_q[commit_desc];
  assign commit_block = desc_block_q[commit_desc];
  assign commit_next = desc_next_q[commit_desc];
  assign commit_data = desc_data_q[commit_desc];
  assign data_queued = (desc_data_q & ~free_q) != '0;

  // list heads and tails
  for (genvar d = 0; d < DiesPerChannel; d++) begin : g_die_lists
    for (genvar k = 0; k < Lists; k++) begin : g_list
      logic push;
      logic pop;
      logic single;

      assign push = link_valid && (link_die == LocalW'(d)) && (link_list == ListW'(k));
      assign pop = commit_valid && (commit_die == LocalW'(d)) && (commit_list == ListW'(k));
      assign single = head_q[d][k] == tail_q[d][k];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q[d][k] <= '0;
          tail_q[d][k] <= '0;
          nonempty_q[d][k] <= 1'b0;
        end else begin
          if (push) begin
            tail_q[d][k] <= link_desc;
            nonempty_q[d][k] <= 1'b1;
            if (!nonempty_q[d][k] || (pop && single)) begin
              head_q[d][k] <= link_desc;
            end else if (pop) begin
              head_q[d][k] <= commit_next;
            end
          end else if (pop) begin
            if (single) begin
              nonempty_q[d][k] <= 1'b0;
            end else begin
              head_q[d][k] <= commit_next;
            end
          end
        end
      end
    end

    assign die_count_next[d] = die_count_q[d] +
        QueueCountW'(allocate && (allocate_die == LocalW'(d))) -
        QueueCountW'(commit_valid && (commit_die == LocalW'(d)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        die_count_q[d] <= '0;
      end else begin
        die_count_q[d] <= die_count_next[d];
      end
    end
  end

  // descriptor flops
  logic [Pool-1:0] header_at;

  for (genvar i = 0; i < Pool; i++) begin : g_desc
    assign header_at[i] = stage_valid_q && stage_header_q && (stage_desc_q == DescW'(i));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        free_q[i] <= 1'b1;
        desc_die_q[i] <= '0;
        desc_block_q[i] <= '0;
        desc_requester_q[i] <= '0;
        desc_cls_q[i] <= '0;
        desc_op_q[i] <= '0;
        desc_held_q[i] <= 1'b0;
        desc_data_q[i] <= 1'b0;
        desc_next_q[i] <= '0;
      end else begin
        if (allocate && (free_first == DescW'(i))) begin
          free_q[i] <= 1'b0;
          desc_data_q[i] <= ppl_fop_pkg::fop_is_data(in_requester, in_hdr.op);
        end else if (free_valid && (free_desc == DescW'(i))) begin
          free_q[i] <= 1'b1;
        end
        if (header_at[i]) begin
          desc_die_q[i] <= stage_die;
          desc_block_q[i] <= stage_hdr.block;
          desc_requester_q[i] <= stage_requester_q;
          desc_cls_q[i] <= stage_cls_q;
          desc_op_q[i] <= stage_hdr.op;
          desc_held_q[i] <= stage_held;
        end else if (commit_valid && (commit_desc == DescW'(i))) begin
          desc_held_q[i] <= 1'b0;
        end
        if (link_valid && link_nonempty && (link_tail == DescW'(i))) begin
          desc_next_q[i] <= link_desc;
        end
      end
    end
  end

  // checks
  logic [Pool-1:0] queued_q;
  logic [Pool-1:0][Pool-1:0] older_q;
  logic [Pool-1:0] older_erase;

  // queued descriptors and their age order, kept for the erase-order check only
  for (genvar i = 0; i < Pool; i++) begin : g_age
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_q[i] <= 1'b0;
        older_q[i]  <= '0;
      end else begin
        if (header_at[i]) begin
          queued_q[i] <= 1'b1;
          older_q[i]  <= queued_q;
        end else begin
          if (commit_valid && (commit_desc == DescW'(i))) begin
            queued_q[i] <= 1'b0;
          end
          if (stage_valid_q && stage_header_q) begin
            older_q[i][stage_desc_q] <= 1'b0;
          end
        end
      end
    end

    assign older_erase[i] = older_q[commit_desc][i] && queued_q[i] &&
        (desc_op_q[i] == ppl_pkg::FOP_ERASE) && (desc_die_q[i] == commit_die) &&
        (desc_block_q[i] == commit_block);
  end

  logic [Places-1:0] commit_inflight_erase;

  for (genvar p = 0; p < Places; p++) begin : g_commit_erase
    assign commit_inflight_erase[p] = erase_inflight[commit_die][p] &&
        (inflight_block[commit_die][p] == commit_block);
  end

  for (genvar d = 0; d < DiesPerChannel; d++) begin : g_die_checks
    a_die_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        die_count_q[d] <= QueueCountW'(QueueDepth));
    a_allocate_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        allocate && (allocate_die == LocalW'(d)) |->
        ((in_cls == LogClass) ? log_intake_room[d] : data_intake_room[d]));
  end

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_q == PoolCountW'($countones(
      free_q
  )));
  a_erase_order_queued :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> older_erase == '0);
  a_erase_order_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> commit_inflight_erase == '0);
  a_commit_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> nonempty_q[commit_die][commit_list] &&
      (head_q[commit_die][commit_list] == commit_desc));
  a_commit_queued :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> queued_q[commit_desc]);
  a_commit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |=> !commit_valid);
  a_free_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> !free_q[free_desc] && !queued_q[free_desc]);
  a_unit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_header |-> current_unit_q < UnitW'(ppl_pkg::UNITS_PER_PAGE - 1) ||
      in_last);
  a_start_header :
  assert property (@(posedge clk) disable iff (!rst_n) in_start == (in_valid && in_header));
  a_no_erase_in_dump :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid && dump_active |-> commit_op != ppl_pkg::FOP_ERASE);
  a_link_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid |-> !(link_nonempty && (link_tail == link_desc)));

endmodule
