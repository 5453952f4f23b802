`ifndef PPL_FOP_TB_CFG
`define PPL_FOP_TB_CFG PPL_CFG_PROD
`endif

module tb_fop;

  import ppl_pkg::*;
  import ppl_fop_pkg::*;

  localparam ppl_cfg_t Cfg = ppl_pkg::`PPL_FOP_TB_CFG;
  localparam int Channels = CHANNELS;
  localparam int DiesPerChannel = Cfg.dies_per_channel;
  localparam int Dies = Channels * DiesPerChannel;
  localparam int Requesters = FOP_REQUESTERS;
  localparam int Places = FOP_PLACES;
  localparam int DataPlaces = FOP_DATA_PLACES;
  localparam int EraseLevel = int'(FCLS_ERASE);

  // an operation whose last beat is accepted in cycle n takes part in every pick whose header
  // appears on the channel in cycle n + PickLatency or later
  localparam longint PickLatency = 5;
  localparam longint CountLag = 2;
  localparam int SeqCountW = 8;
  localparam longint DrainLimit = 200000;
  localparam longint CycleLimit = 2000000;
  localparam longint LogLatencyLimit = 400;

  // a header first seen in the step after the first step of a dump was picked before the dump
  localparam longint DumpEraseLatency = 2;
  localparam longint DumpSettleCycles = 10000;

  // a failed program or erase is reported within a few arbitration rounds of the 8 channels
  localparam longint BadLatencyLimit = 32;

  // a status stream waits at most for one status of every other channel, each up to 17 beats,
  // plus the routing stages
  localparam int StatusStallLimit = (Channels - 1) * (UNITS_PER_PAGE + 1) + 8;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // a falling edge after time zero, so the reset applies also to flops that start from a random state
  initial #1 rst_n = 1'b0;

  // dut ports
  logic [FOP_EPOCH_W-1:0] op_epoch = '0;
  logic [Requesters-1:0] req_valid = '0;
  logic [Requesters-1:0] req_ready;
  logic [Requesters-1:0][FL_DATA_W-1:0] req_data = '0;
  logic [Requesters-1:0] req_last = '0;
  logic [Requesters-1:0][FOP_CLASS_W-1:0] req_cls = '0;
  logic prg_retry = 1'b0;
  logic [Requesters-1:0] sts_valid;
  logic [Requesters-1:0][FL_DATA_W-1:0] sts_data;
  logic [Requesters-1:0] sts_last;
  logic [Channels-1:0] m_fl_req_tvalid;
  logic [Channels-1:0] m_fl_req_tready = '0;
  logic [Channels-1:0][FL_DATA_W-1:0] m_fl_req_tdata;
  logic [Channels-1:0] m_fl_req_tlast;
  logic [Channels-1:0] s_fl_sts_tvalid = '0;
  logic [Channels-1:0] s_fl_sts_tready;
  logic [Channels-1:0][FL_DATA_W-1:0] s_fl_sts_tdata = '0;
  logic [Channels-1:0] s_fl_sts_tlast = '0;
  logic bad_valid;
  logic [SB_W-1:0] bad_sb;
  logic [DIE_W-1:0] bad_die;
  logic [FOP_CLASSES-1:0][SeqCountW-1:0] seq_class_count;
  logic [FL_OPS-1:0][SeqCountW-1:0] seq_op_count;
  logic [Channels-1:0] nrg_issue_valid;
  fop_cost_e [Channels-1:0] nrg_issue_class;
  logic [Channels-1:0] nrg_done_valid;
  fop_cost_e [Channels-1:0] nrg_done_class;
  logic data_busy;
  logic dump_active = 1'b0;

  // the driven vectors are built in these copies during a step and written once at its end
  logic [Requesters-1:0] req_valid_next;
  logic [Requesters-1:0][FL_DATA_W-1:0] req_data_next;
  logic [Requesters-1:0] req_last_next;
  logic [Requesters-1:0][FOP_CLASS_W-1:0] req_cls_next;
  logic prg_retry_next;
  logic [Channels-1:0] s_fl_sts_tvalid_next;
  logic [Channels-1:0][FL_DATA_W-1:0] s_fl_sts_tdata_next;
  logic [Channels-1:0] s_fl_sts_tlast_next;
  logic [Channels-1:0] m_fl_req_tready_next;

  ppl_fop #(
      .Cfg(Cfg)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .op_epoch(op_epoch),
      .dump_active(dump_active),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_data(req_data),
      .req_last(req_last),
      .req_cls(req_cls),
      .prg_retry(prg_retry),
      .sts_valid(sts_valid),
      .sts_data(sts_data),
      .sts_last(sts_last),
      .m_fl_req_tvalid(m_fl_req_tvalid),
      .m_fl_req_tready(m_fl_req_tready),
      .m_fl_req_tdata(m_fl_req_tdata),
      .m_fl_req_tlast(m_fl_req_tlast),
      .s_fl_sts_tvalid(s_fl_sts_tvalid),
      .s_fl_sts_tready(s_fl_sts_tready),
      .s_fl_sts_tdata(s_fl_sts_tdata),
      .s_fl_sts_tlast(s_fl_sts_tlast),
      .bad_valid(bad_valid),
      .bad_sb(bad_sb),
      .bad_die(bad_die),
      .nrg_issue_valid(nrg_issue_valid),
      .nrg_issue_class(nrg_issue_class),
      .nrg_done_valid(nrg_done_valid),
      .nrg_done_class(nrg_done_class),
      .data_busy(data_busy)
  );

  // operations at the sequencers, read from every channel's place table and summed a cycle late
  logic [Channels-1:0][FOP_CLASSES-1:0][SeqCountW-1:0] place_class_count;
  logic [Channels-1:0][FL_OPS-1:0][SeqCountW-1:0] place_op_count;

  for (genvar c = 0; c < Channels; c++) begin : g_place_count
    for (genvar k = 0; k < FOP_CLASSES; k++) begin : g_class
      assign place_class_count[c][k] = SeqCountW'(dut.g_channel[c].u_chan.u_place.class_count[k]);
    end
    for (genvar o = 0; o < FL_OPS; o++) begin : g_op
      assign place_op_count[c][o] = SeqCountW'(dut.g_channel[c].u_chan.u_place.op_count[o]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_class_count <= '0;
      seq_op_count <= '0;
    end else begin
      logic [FOP_CLASSES-1:0][SeqCountW-1:0] class_sum;
      logic [FL_OPS-1:0][SeqCountW-1:0] op_sum;

      class_sum = '0;
      op_sum = '0;
      for (int c = 0; c < Channels; c++) begin
        for (int k = 0; k < FOP_CLASSES; k++) class_sum[k] += place_class_count[c][k];
        for (int o = 0; o < FL_OPS; o++) op_sum[o] += place_op_count[c][o];
      end
      seq_class_count <= class_sum;
      seq_op_count <= op_sum;
    end
  end

  // one flash operation, followed from its requester to its status
  class FlOp;
    int id;
    int requester;
    int cls;
    bit retry;
    int generation;
    fl_req_hdr_t hdr;
    logic [FL_DATA_W-1:0] unit_beats[$];
    longint offer_cycle = -1;
    longint header_cycle = -1;
    longint last_cycle = -1;
    longint issue_cycle = -1;
    longint status_cycle = -1;
    FlOp deciders[$];
    bit delivered;
    logic [OP_ID_W-1:0] dut_id;
    fl_sts_hdr_t sts;
    logic [FL_DATA_W-1:0] sts_units[$];

    function automatic bit is_erase();
      return hdr.op == FOP_ERASE;
    endfunction

    function automatic bit is_program();
      return (hdr.op == FOP_PROGRAM) || (hdr.op == FOP_SLC_PROGRAM);
    endfunction

    function automatic logic [FL_DATA_W-1:0] beat(int index);
      return (index == 0) ? FL_DATA_W'(hdr) : unit_beats[index-1];
    endfunction
  endclass

  typedef struct {
    longint when;
    int cls;
    int op;
  } count_drop_t;

  typedef struct {
    int key;
    longint due;
  } bad_wait_t;

  // scoreboard state
  longint cycle = 0;
  longint dump_first = -1;
  int generation = 0;
  int next_id = 0;

  FlOp die_wait[Dies][$];
  FlOp die_live[Dies][$];
  FlOp die_flight[Dies][$];
  FlOp sts_expect[int];
  bad_wait_t bad_expect[$];
  int outstanding = 0;
  int cnt_cls[FOP_CLASSES];
  int cnt_op[FL_OPS];
  count_drop_t count_drops[$];
  bit exp_issue[Channels];
  int exp_issue_cost[Channels];
  bit exp_done[Channels];
  int exp_done_cost[Channels];
  bit exp_done_late[Channels];
  int exp_done_late_cost[Channels];
  int data_open = 0;
  longint last_break[Dies];
  longint last_pick[Dies];
  int fairness_checks = 0;
  int sts_stall[Channels];
  int sts_stall_max = 0;

  // requester models
  FlOp req_cur[Requesters];
  int req_beat[Requesters];
  FlOp script_q[Requesters][$];
  int req_ctx[Requesters];
  FlOp rx_cur[Requesters];
  int rx_beat[Requesters];
  int page_next[Dies];

  // sequencer models
  FlOp chan_op[Channels];
  int chan_beat[Channels];
  FlOp seq_q[Dies][$];
  bit seq_busy[Dies];
  longint seq_end[Dies];
  FlOp sts_q[Channels][$];
  FlOp sts_cur[Channels];
  int sts_beat[Channels];

  // knobs
  int rate[Requesters];
  int gap_pct = 20;
  int tready_pct = 100;
  int sts_gap_pct = 10;
  int read_min = 20;
  int read_max = 60;
  int prog_min = 50;
  int prog_max = 200;
  int slc_min = 30;
  int slc_max = 80;
  int erase_min = 100;
  int erase_max = 400;
  int prog_fail_pm = 0;
  int erase_fail_pm = 0;
  int unc_pm = 0;
  int block_span = 1024;
  int hot_dies[$];
  bit log_one_per_die = 1'b0;
  bit prg_dump_class = 1'b1;

  // reset control
  int reset_request = 0;
  int reset_left = 0;
  bit first_after_reset = 1'b0;

  // measurements
  int dropped_statuses = 0;
  int held_issued = 0;
  int log_beside_two_data = 0;
  longint log_latency_max = 0;
  int first_cycle_offers = 0;
  int pool_full_seen = 0;
  int stray_pct = 0;
  int strays_sent = 0;
  int issue_events = 0;
  int retry_issues = 0;
  int done_events = 0;
  int priority_checks = 0;
  int delivered_total = 0;

  function automatic void fail(string message);
    $display("FAIL cycle %0d: %s", cycle, message);
    $fatal(1, "tb_fop: %s", message);
  endfunction

  function automatic int chan_of(int die);
    return die % Channels;
  endfunction

  function automatic int key_of(int requester, int ctx);
    return requester * 65536 + ctx;
  endfunction

  function automatic int pick(int low, int high);
    return int'($urandom_range(high, low));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

  function automatic bit chance_pm(int per_mille);
    return int'($urandom_range(999, 0)) < per_mille;
  endfunction

  // operation generation
  function automatic int pick_die();
    if (hot_dies.size() != 0) begin
      return hot_dies[pick(0, hot_dies.size()-1)];
    end
    return pick(0, Dies - 1);
  endfunction

  function automatic FlOp make_op(int requester, int die, int block, int cls, fl_op_e op,
                                  int unit_beats);
    FlOp item = new;
    item.id = next_id;
    next_id++;
    item.requester = requester;
    item.cls = cls;
    item.generation = generation;
    item.hdr = '0;
    item.hdr.die = DIE_W'(die);
    item.hdr.block = SB_W'(block);
    item.hdr.page = PAGE_W'(page_next[die]);
    page_next[die] = (page_next[die] + 1) % 2048;
    item.hdr.op = op;
    item.hdr.slc = op == FOP_SLC_PROGRAM;
    item.hdr.unit_count = 5'(unit_beats);
    item.hdr.op_id = OP_ID_W'(req_ctx[requester]);
    req_ctx[requester] = (req_ctx[requester] + 1) % 65536;
    for (int i = 0; i < unit_beats; i++) begin
      fl_req_unit_t unit;
      unit.addr = UNIT_ADDR_W'({$urandom(), $urandom()});
      unit.unit = UNIT_W'(i);
      unit.spare_lpa = LPA_W'($urandom());
      unit.spare_valid = 1'($urandom());
      item.unit_beats.push_back(FL_DATA_W'(unit));
    end
    return item;
  endfunction

  function automatic bit log_busy(int die);
    for (int i = 0; i < die_live[die].size(); i++) begin
      if (die_live[die][i].requester == int'(FOP_REQ_JRNL) && !die_live[die][i].delivered) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic FlOp random_op(int requester);
    int die;
    int block;
    int choice;
    die   = pick_die();
    block = pick(0, block_span - 1);
    case (requester)
      int'(FOP_REQ_JRNL): begin
        if (log_one_per_die && log_busy(die)) begin
          return null;
        end
        return make_op(requester, die, block, FCLS_LOG, FOP_SLC_PROGRAM, UNITS_PER_PAGE);
      end
      int'(FOP_REQ_HRD): return make_op(requester, die, block, FCLS_HOST_READ, FOP_READ, 1);
      int'(FOP_REQ_PRG): begin
        choice = pick(0, 9);
        if (choice < 6) begin
          return make_op(requester, die, block, FCLS_HOST_PROG, FOP_PROGRAM, UNITS_PER_PAGE);
        end else if (choice < 9 || !prg_dump_class) begin
          FlOp item = make_op(requester, die, block, FCLS_GC, FOP_PROGRAM, UNITS_PER_PAGE);
          item.retry = chance(30);
          return item;
        end
        return make_op(requester, die, block, FCLS_LOG, FOP_SLC_PROGRAM, UNITS_PER_PAGE);
      end
      int'(FOP_REQ_GC):
      return make_op(requester, die, block, FCLS_GC, FOP_READ, pick(1, UNITS_PER_PAGE));
      int'(FOP_REQ_ERS): return make_op(requester, die, block, FCLS_ERASE, FOP_ERASE, 0);
      default: begin
        if (chance(70)) begin
          return make_op(requester, die, block, FCLS_LOG, FOP_READ, pick(1, UNITS_PER_PAGE));
        end
        return make_op(requester, die, block, FCLS_ERASE, FOP_ERASE, 0);
      end
    endcase
  endfunction

  // held operations, from the rule: an erase holds later operations on its (die, block) until its
  // status is accepted, and a held operation holds later ones on its block until it issues; the
  // bounds differ while the deciding event is unknown or falls within a few cycles of the header
  function automatic void capture_deciders(FlOp item);
    int die = int'(item.hdr.die);
    for (int i = 0; i < die_live[die].size(); i++) begin
      FlOp other = die_live[die][i];
      if (other != item && other.hdr.block == item.hdr.block && other.header_cycle < item.header_cycle) begin
        item.deciders.push_back(other);
      end
    end
  endfunction

  function automatic void held_bounds(FlOp item, output bit lo, output bit hi);
    longint header = item.header_cycle;
    lo = item.is_erase();
    hi = lo;
    foreach (item.deciders[i]) begin
      FlOp other = item.deciders[i];
      if (other.is_erase()) begin
        if (other.status_cycle > header + 2 || (other.status_cycle < 0 && cycle > header + 2)) begin
          lo = 1'b1;
          hi = 1'b1;
        end else if (other.status_cycle < 0 || other.status_cycle >= header - 2) begin
          hi = 1'b1;
        end
      end else begin
        bit other_lo;
        bit other_hi;
        held_bounds(other, other_lo, other_hi);
        if (other_lo && (other.issue_cycle > header + 4 || (other.issue_cycle < 0 && cycle > header + 4))) begin
          lo = 1'b1;
          hi = 1'b1;
        end else if (other_hi && (other.issue_cycle < 0 || other.issue_cycle >= header - 2)) begin
          hi = 1'b1;
        end
      end
    end
  endfunction

  function automatic bit held_known(FlOp item);
    bit lo;
    bit hi;
    held_bounds(item, lo, hi);
    return lo == hi;
  endfunction

  function automatic bit held(FlOp item);
    bit lo;
    bit hi;
    held_bounds(item, lo, hi);
    return hi;
  endfunction

  function automatic int level(FlOp item);
    return held(item) ? EraseLevel : item.cls;
  endfunction

  function automatic void check_issue(FlOp item, fop_op_id_t id);
    int die = int'(item.hdr.die);
    int data_count = 0;
    if (id.epoch != op_epoch || int'(id.die) != die || id.reserved != '0 || int'(id.place) >= Places) begin
      fail($sformatf("op %0d bad op id %h", item.id, id));
    end

    // places
    for (int i = 0; i < die_flight[die].size(); i++) begin
      if (die_flight[die][i].cls != int'(FCLS_LOG)) begin
        data_count++;
      end
      if (die_flight[die][i].dut_id[FOP_PLACE_W-1:0] == id.place) begin
        fail($sformatf("op %0d reuses place %0d of die %0d", item.id, id.place, die));
      end
    end
    if (die_flight[die].size() >= Places) begin
      fail($sformatf("op %0d exceeds the places of die %0d", item.id, die));
    end
    if (item.cls != int'(FCLS_LOG) && data_count >= DataPlaces) begin
      fail($sformatf("op %0d takes a third data place on die %0d", item.id, die));
    end
    if (item.cls == int'(FCLS_LOG) && data_count == DataPlaces) begin
      log_beside_two_data++;
    end

    // erase order
    for (int i = 0; i < die_live[die].size(); i++) begin
      FlOp other = die_live[die][i];
      if (other != item && other.is_erase() && other.hdr.block == item.hdr.block &&
          other.header_cycle < item.header_cycle &&
          (other.status_cycle < 0 || other.status_cycle >= cycle)) begin
        fail($sformatf(
             "op %0d on die %0d block %0d passes erase %0d", item.id, die, item.hdr.block, other.id
             ));
      end
    end

    // an erase never passes an older operation of its block
    if (item.is_erase()) begin
      for (int i = 0; i < die_wait[die].size(); i++) begin
        FlOp other = die_wait[die][i];
        if (other != item && other.hdr.block == item.hdr.block && other.header_cycle < item.header_cycle) begin
          fail(
              $sformatf(
              "erase %0d on die %0d block %0d passes op %0d", item.id, die, item.hdr.block, other.id
              ));
        end
      end
    end

    // queue order within a list and priority between lists
    for (int i = 0; i < die_wait[die].size(); i++) begin
      FlOp other = die_wait[die][i];
      if (other == item || !held_known(other) || !held_known(item)) begin
        continue;
      end
      if (level(other) == level(item) && other.header_cycle < item.header_cycle) begin
        fail($sformatf("op %0d passes op %0d of the same list on die %0d", item.id, other.id, die));
      end
      if (other.last_cycle >= 0 && other.last_cycle + PickLatency <= cycle && level(
              other
          ) < level(
              item
          )) begin
        if (item.cls != int'(FCLS_LOG) || other.cls == int'(FCLS_LOG)) begin
          fail($sformatf(
               "op %0d (level %0d) issued before op %0d (level %0d) on die %0d",
               item.id,
               level(
                   item
               ),
               other.id,
               level(
                   other
               ),
               die
               ));
        end
      end
      priority_checks++;
    end
  endfunction

  // energy events: operations that passed no admission, a GC program placed again after a failure
  // among them, are charged when taken in, every status returned removes its cost; log writer
  // programs are log pages
  function automatic bit admitted(FlOp item);
    return item.requester == int'(FOP_REQ_HRD) || item.requester == int'(FOP_REQ_GC) ||
        item.requester == int'(FOP_REQ_ERS) ||
        (item.requester == int'(FOP_REQ_PRG) && item.cls == int'(FCLS_GC) && !item.retry);
  endfunction

  function automatic int cost_of(FlOp item);
    case (item.hdr.op)
      FOP_READ: return int'(FOP_COST_READ);
      FOP_PROGRAM: return int'(FOP_COST_TLC_PROG);
      FOP_SLC_PROGRAM:
      return item.requester == int'(FOP_REQ_JRNL) ? int'(FOP_COST_LOG_PAGE) : int'(FOP_COST_SLC_PROG);
      default: return int'(FOP_COST_ERASE);
    endcase
  endfunction

  function automatic bit is_data(FlOp item);
    return item.requester == int'(FOP_REQ_PRG) && item.is_program();
  endfunction

  // an issue event comes in the cycle of the header, a done event one cycle after the status header
  function automatic void event_step();
    for (int c = 0; c < Channels; c++) begin
      if (nrg_issue_valid[c] != exp_issue[c] ||
          (exp_issue[c] && int'(nrg_issue_class[c]) != exp_issue_cost[c])) begin
        fail($sformatf(
             "channel %0d issue event %0d class %0d, expected %0d class %0d",
             c,
             nrg_issue_valid[c],
             nrg_issue_class[c],
             exp_issue[c],
             exp_issue_cost[c]
             ));
      end
      if (nrg_done_valid[c] != exp_done_late[c] ||
          (exp_done_late[c] && int'(nrg_done_class[c]) != exp_done_late_cost[c])) begin
        fail($sformatf(
             "channel %0d done event %0d class %0d, expected %0d class %0d",
             c,
             nrg_done_valid[c],
             nrg_done_class[c],
             exp_done_late[c],
             exp_done_late_cost[c]
             ));
      end
      issue_events += int'(exp_issue[c]);
      done_events += int'(exp_done_late[c]);
      exp_issue[c] = 1'b0;
      exp_done_late[c] = exp_done[c];
      exp_done_late_cost[c] = exp_done_cost[c];
      exp_done[c] = 1'b0;
    end
  endfunction

  // a die is surely eligible when it has an operation that is not held, visible to the pick and
  // with a place, counting places released in the last three cycles as still taken
  function automatic bit surely_eligible(int d);
    int total = 0;
    int data = 0;
    for (int i = 0; i < die_flight[d].size(); i++) begin
      total++;
      data += int'(die_flight[d][i].cls != int'(FCLS_LOG));
    end
    for (int i = 0; i < die_live[d].size(); i++) begin
      if (die_live[d][i].status_cycle >= 0 && die_live[d][i].status_cycle >= cycle - 3) begin
        total++;
        data += int'(die_live[d][i].cls != int'(FCLS_LOG));
      end
    end
    for (int i = 0; i < die_wait[d].size(); i++) begin
      FlOp item = die_wait[d][i];
      if (!held_known(
              item
          ) || held(
              item
          ) || item.last_cycle < 0 || item.last_cycle + PickLatency > cycle) begin
        continue;
      end
      if (item.cls == int'(FCLS_LOG) ? total < Places : (data < DataPlaces && total < Places)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // round robin: between two picks of one die, every other die of the channel that stayed surely
  // eligible is picked
  function automatic void check_round_robin(int die);
    longint pick = cycle - 2;
    longint previous = last_pick[die];
    for (int e = chan_of(die); e < Dies; e += Channels) begin
      if (e != die && previous >= 0 && last_break[e] < previous && last_pick[e] < previous) begin
        fail($sformatf("die %0d picked twice while die %0d waited since cycle %0d", die, e, previous
             ));
      end
    end
    fairness_checks++;
    last_pick[die] = pick;
  endfunction

  // requester models
  function automatic void requester_step(int r);
    if (req_valid[r] && req_beat[r] == 0 && req_cur[r].offer_cycle < 0) begin
      req_cur[r].offer_cycle = cycle;
    end
    if (req_valid[r] && req_ready[r]) begin
      FlOp item = req_cur[r];
      if (req_beat[r] == 0) begin
        int die = int'(item.hdr.die);
        item.header_cycle = cycle;
        capture_deciders(item);
        die_wait[die].push_back(item);
        die_live[die].push_back(item);
        if (!admitted(item)) begin
          exp_issue[chan_of(die)] = 1'b1;
          exp_issue_cost[chan_of(die)] = cost_of(item);
          retry_issues += int'(item.retry);
        end
        if (is_data(item)) begin
          data_open++;
        end
      end
      if (req_last[r]) begin
        item.last_cycle = cycle;
        req_cur[r] = null;
      end else begin
        req_beat[r]++;
      end
    end

    // next beat
    if (req_cur[r] == null) begin
      if (script_q[r].size() != 0) begin
        req_cur[r]  = script_q[r].pop_front();
        req_beat[r] = 0;
        outstanding++;
      end else if (rate[r] != 0 && chance(rate[r])) begin
        req_cur[r]  = random_op(r);
        req_beat[r] = 0;
        if (req_cur[r] != null) begin
          outstanding++;
        end
      end
    end
    if (req_cur[r] == null) begin
      req_valid_next[r] = 1'b0;
    end else if (!req_valid[r] || req_ready[r]) begin
      if (req_beat[r] != 0 && chance(gap_pct)) begin
        req_valid_next[r] = 1'b0;
      end else begin
        req_valid_next[r] = 1'b1;
        req_data_next[r]  = req_cur[r].beat(req_beat[r]);
        req_last_next[r]  = req_beat[r] == int'(req_cur[r].hdr.unit_count);
        req_cls_next[r]   = FOP_CLASS_W'(req_cur[r].cls);
        if (r == int'(FOP_REQ_PRG)) begin
          prg_retry_next = req_cur[r].retry;
        end
      end
    end
  endfunction

  // channel monitor and sequencer intake
  function automatic FlOp find_waiting(int die, fl_req_hdr_t header);
    for (int i = 0; i < die_wait[die].size(); i++) begin
      if (die_wait[die][i].hdr.page == header.page) begin
        FlOp item = die_wait[die][i];
        die_wait[die].delete(i);
        return item;
      end
    end
    return null;
  endfunction

  function automatic void channel_step(int c);
    fl_req_hdr_t header;
    fl_req_hdr_t expected_header;
    logic [FL_DATA_W-1:0] expected_beat;
    if (!m_fl_req_tvalid[c]) begin
      return;
    end
    header = fl_req_hdr_t'(m_fl_req_tdata[c]);

    // first sight of a request
    if (chan_op[c] == null) begin
      FlOp item;
      int  die = int'(header.die);
      if (chan_of(die) != c || die >= Dies) begin
        fail($sformatf("channel %0d carries a request for die %0d", c, die));
      end
      item = find_waiting(die, header);
      if (item == null) begin
        fail($sformatf("channel %0d carries an unknown request %h", c, header));
      end
      expected_header = item.hdr;
      expected_header.op_id = header.op_id;
      if (expected_header != header) begin
        fail($sformatf("op %0d header changed: %h, expected %h", item.id, header, expected_header));
      end
      item.issue_cycle = cycle;
      check_issue(item, fop_op_id_t'(header.op_id));
      if (item.is_erase() && dump_first >= 0 && cycle >= dump_first + DumpEraseLatency) begin
        fail($sformatf(
             "erase %0d on die %0d issued %0d cycles into a dump", item.id, die, cycle - dump_first
             ));
      end
      check_round_robin(die);
      item.dut_id = header.op_id;
      if (held(item)) begin
        held_issued++;
      end
      // from the first offer of the header, so that intake is measured too; a log page held behind
      // an erase of its block waits for that erase, which comes last
      if (item.requester == int'(FOP_REQ_JRNL) && !held(
              item
          ) && item.offer_cycle >= 0 && cycle - item.offer_cycle > log_latency_max) begin
        log_latency_max = cycle - item.offer_cycle;
      end
      die_flight[die].push_back(item);
      cnt_cls[item.cls]++;
      cnt_op[int'(item.hdr.op)]++;
      chan_op[c]   = item;
      chan_beat[c] = 0;
    end

    // every beat, held or accepted
    if (chan_beat[c] == 0) begin
      expected_header = chan_op[c].hdr;
      expected_header.op_id = chan_op[c].dut_id;
      expected_beat = FL_DATA_W'(expected_header);
    end else begin
      expected_beat = chan_op[c].unit_beats[chan_beat[c]-1];
    end
    if (m_fl_req_tdata[c] != expected_beat) begin
      fail($sformatf(
           "op %0d beat %0d is %h, expected %h",
           chan_op[c].id,
           chan_beat[c],
           m_fl_req_tdata[c],
           expected_beat
           ));
    end
    if (m_fl_req_tlast[c] != (chan_beat[c] == int'(chan_op[c].hdr.unit_count))) begin
      fail($sformatf("op %0d last flag wrong at beat %0d", chan_op[c].id, chan_beat[c]));
    end
    if (m_fl_req_tready[c]) begin
      if (m_fl_req_tlast[c]) begin
        seq_q[int'(chan_op[c].hdr.die)].push_back(chan_op[c]);
        chan_op[c] = null;
      end else begin
        chan_beat[c]++;
      end
    end
  endfunction

  // sequencer models: each die runs its operations in arrival order, the dies in parallel
  function automatic void finish_op(FlOp item);
    int unit_beats = item.unit_beats.size();
    bit any_unc = 1'b0;
    item.sts = '0;
    item.sts.reserved = 40'({$urandom(), $urandom()});
    item.sts.op_id = item.dut_id;
    item.sts.result = FRES_OK;
    item.sts_units.delete();
    if (item.hdr.op == FOP_READ) begin
      item.sts.unit_count = 5'(unit_beats);
      item.sts.erased = 1'($urandom_range(9, 0) == 0);
      for (int i = 0; i < unit_beats; i++) begin
        fl_sts_unit_t unit;
        fl_req_unit_t request_unit;
        request_unit = fl_req_unit_t'(item.unit_beats[i]);
        unit.reserved = 26'($urandom());
        unit.spare_valid = 1'($urandom());
        unit.spare_lpa = LPA_W'($urandom());
        unit.erased = item.sts.erased;
        unit.uncorrectable = chance_pm(unc_pm);
        unit.unit = request_unit.unit;
        any_unc |= unit.uncorrectable;
        item.sts_units.push_back(FL_DATA_W'(unit));
      end
      if (any_unc) begin
        item.sts.result = FRES_UNCORRECTABLE;
      end
    end else if (item.is_program() && chance_pm(prog_fail_pm)) begin
      item.sts.result = FRES_FAIL;
    end else if (item.is_erase() && chance_pm(erase_fail_pm)) begin
      item.sts.result = FRES_FAIL;
    end
  endfunction

  function automatic int duration(FlOp item);
    case (item.hdr.op)
      FOP_READ: return pick(read_min, read_max);
      FOP_PROGRAM: return pick(prog_min, prog_max);
      FOP_SLC_PROGRAM: return pick(slc_min, slc_max);
      default: return pick(erase_min, erase_max);
    endcase
  endfunction

  function automatic void die_step(int d);
    if (!seq_busy[d] && seq_q[d].size() != 0) begin
      seq_busy[d] = 1'b1;
      seq_end[d]  = cycle + longint'(duration(seq_q[d][0]));
    end
    if (seq_busy[d] && cycle >= seq_end[d]) begin
      FlOp item = seq_q[d].pop_front();
      finish_op(item);
      sts_q[chan_of(d)].push_back(item);
      seq_busy[d] = 1'b0;
    end
  endfunction

  function automatic logic [FL_DATA_W-1:0] status_beat(FlOp item, int index);
    return (index == 0) ? FL_DATA_W'(item.sts) : item.sts_units[index-1];
  endfunction

  function automatic void remove_flight(FlOp item);
    int die = int'(item.hdr.die);
    for (int i = 0; i < die_flight[die].size(); i++) begin
      if (die_flight[die][i] == item) begin
        die_flight[die].delete(i);
        return;
      end
    end
    fail($sformatf("status of op %0d, which is not in flight", item.id));
  endfunction

  function automatic void status_accepted(FlOp item);
    if (item.generation != generation) begin
      dropped_statuses++;
      return;
    end
    item.status_cycle = cycle;
    if (is_data(item)) begin
      data_open--;
    end
    sts_expect[key_of(item.requester, int'(item.hdr.op_id))] = item;
    if (item.sts.result == FRES_FAIL && (item.is_program() || item.is_erase())) begin
      bad_wait_t wait_entry;
      wait_entry.key = {item.hdr.block, item.hdr.die};
      wait_entry.due = cycle + BadLatencyLimit;
      bad_expect.push_back(wait_entry);
    end
  endfunction

  // a status for no outstanding operation: a fourth place, a die of another channel, reserved bits
  // set, or another epoch
  // the op id stays outstanding until the last beat of its status, so its done event follows that beat
  function automatic void status_finished(FlOp item);
    count_drop_t drop;
    if (item.generation != generation) begin
      return;
    end
    remove_flight(item);
    exp_done[chan_of(int'(item.hdr.die))] = 1'b1;
    exp_done_cost[chan_of(int'(item.hdr.die))] = cost_of(item);
    drop.when = cycle + CountLag;
    drop.cls = item.cls;
    drop.op = int'(item.hdr.op);
    count_drops.push_back(drop);
  endfunction

  function automatic FlOp stray_status(int c);
    FlOp item = new;
    fop_op_id_t id;
    item.id = -1;
    item.generation = -1;
    id = '0;
    id.epoch = op_epoch;
    id.die = DIE_W'(pick(0, DiesPerChannel - 1) * Channels + c);
    id.place = FOP_PLACE_W'(pick(0, Places - 1));
    case (pick(
        0, 3
    ))
      0: id.place = FOP_PLACE_W'(Places);
      1: id.die = DIE_W'((c + 1) % Channels);
      2: id.reserved = 4'(pick(1, 15));
      default: id.epoch = op_epoch + 4'(pick(1, 15));
    endcase
    item.dut_id = OP_ID_W'(id);
    item.sts = fl_sts_hdr_t'({$urandom(), $urandom()});
    item.sts.op_id = item.dut_id;
    item.sts.unit_count = 5'(pick(0, 3));
    for (int i = 0; i < int'(item.sts.unit_count); i++) begin
      item.sts_units.push_back({$urandom(), $urandom()});
    end
    return item;
  endfunction

  function automatic void status_step(int c, bit in_reset);
    if (!in_reset && s_fl_sts_tvalid[c] && !s_fl_sts_tready[c]) begin
      sts_stall[c]++;
      if (sts_stall[c] > sts_stall_max) begin
        sts_stall_max = sts_stall[c];
      end
      if (sts_stall[c] > StatusStallLimit) begin
        fail($sformatf("status stream %0d held for %0d cycles", c, sts_stall[c]));
      end
    end else begin
      sts_stall[c] = 0;
    end
    if (!in_reset && s_fl_sts_tvalid[c] && s_fl_sts_tready[c]) begin
      FlOp item = sts_cur[c];
      if (sts_beat[c] == 0) begin
        status_accepted(item);
      end
      if (s_fl_sts_tlast[c]) begin
        status_finished(item);
        sts_cur[c] = null;
      end else begin
        sts_beat[c]++;
      end
    end
    if (sts_cur[c] == null && stray_pct != 0 && chance(stray_pct)) begin
      sts_cur[c]  = stray_status(c);
      sts_beat[c] = 0;
      strays_sent++;
    end
    if (sts_cur[c] == null && sts_q[c].size() != 0) begin
      sts_cur[c]  = sts_q[c].pop_front();
      sts_beat[c] = 0;
    end
    if (sts_cur[c] == null) begin
      s_fl_sts_tvalid_next[c] = 1'b0;
    end else if (!s_fl_sts_tvalid[c] || (s_fl_sts_tready[c] && !in_reset)) begin
      if (chance(sts_gap_pct)) begin
        s_fl_sts_tvalid_next[c] = 1'b0;
      end else begin
        s_fl_sts_tvalid_next[c] = 1'b1;
        s_fl_sts_tdata_next[c]  = status_beat(sts_cur[c], sts_beat[c]);
        s_fl_sts_tlast_next[c]  = sts_beat[c] == int'(sts_cur[c].sts.unit_count);
      end
    end
  endfunction

  // requester status ports
  function automatic void delivery_step(int r);
    fl_sts_hdr_t header;
    fl_sts_hdr_t expected;
    FlOp item;
    if (!sts_valid[r]) begin
      return;
    end
    if (rx_cur[r] == null) begin
      int key;
      header = fl_sts_hdr_t'(sts_data[r]);
      key = key_of(r, int'(header.op_id));
      if (!sts_expect.exists(key)) begin
        fail($sformatf("requester %0d gets an unexpected status %h", r, header));
      end
      item = sts_expect[key];
      sts_expect.delete(key);
      expected = item.sts;
      expected.op_id = item.hdr.op_id;
      if (header != expected) begin
        fail($sformatf("op %0d status %h, expected %h", item.id, header, expected));
      end
      if (sts_last[r] != (item.sts.unit_count == 0)) begin
        fail($sformatf("op %0d status last flag wrong", item.id));
      end
      if (sts_last[r]) begin
        item.delivered = 1'b1;
        outstanding--;
        delivered_total++;
      end else begin
        rx_cur[r]  = item;
        rx_beat[r] = 0;
      end
    end else begin
      item = rx_cur[r];
      if (sts_data[r] != item.sts_units[rx_beat[r]]) begin
        fail($sformatf("op %0d status unit %0d wrong", item.id, rx_beat[r]));
      end
      if (sts_last[r] != (rx_beat[r] == item.sts_units.size() - 1)) begin
        fail($sformatf("op %0d status unit last flag wrong", item.id));
      end
      if (sts_last[r]) begin
        item.delivered = 1'b1;
        outstanding--;
        delivered_total++;
        rx_cur[r] = null;
      end else begin
        rx_beat[r]++;
      end
    end
  endfunction

  function automatic void bad_step();
    int key;
    bit found;
    if (bad_expect.size() != 0 && bad_expect[0].due < cycle) begin
      fail($sformatf(
           "no bad event for sb %0d die %0d",
           bad_expect[0].key >> DIE_W,
           bad_expect[0].key % (1 << DIE_W)
           ));
    end
    if (!bad_valid) begin
      return;
    end
    key   = {bad_sb, bad_die};
    found = 1'b0;
    for (int i = 0; i < bad_expect.size() && !found; i++) begin
      if (bad_expect[i].key == key) begin
        bad_expect.delete(i);
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("unexpected bad event sb %0d die %0d", bad_sb, bad_die));
    end
  endfunction

  // operations at the sequencers, counted from the first cycle of a header on the channel until
  // CountLag cycles after its status header is accepted
  function automatic void count_step();
    while (count_drops.size() != 0 && count_drops[0].when <= cycle) begin
      cnt_cls[count_drops[0].cls]--;
      cnt_op[count_drops[0].op]--;
      void'(count_drops.pop_front());
    end
    for (int k = 0; k < FOP_CLASSES; k++) begin
      if (int'(seq_class_count[k]) != cnt_cls[k]) begin
        fail($sformatf("class %0d count %0d, expected %0d", k, seq_class_count[k], cnt_cls[k]));
      end
    end
    for (int o = 0; o < FL_OPS; o++) begin
      if (int'(seq_op_count[o]) != cnt_op[o]) begin
        fail($sformatf("op %0d count %0d, expected %0d", o, seq_op_count[o], cnt_op[o]));
      end
    end
  endfunction

  function automatic void prune_step();
    for (int d = 0; d < Dies; d++) begin
      for (int i = die_live[d].size() - 1; i >= 0; i--) begin
        FlOp item = die_live[d][i];
        if (item.delivered && (item.status_cycle + 16 < cycle) && (item.issue_cycle + 16 < cycle)) begin
          die_live[d].delete(i);
        end
      end
    end
  endfunction

  // a reset drops everything the scheduler holds, while the sequencers keep their operations and
  // abandon a status message that is partly sent
  function automatic void begin_reset();
    generation++;
    op_epoch <= op_epoch + 1'b1;
    dump_active <= 1'b0;
    dump_first = -1;
    for (int d = 0; d < Dies; d++) begin
      die_wait[d].delete();
      die_live[d].delete();
      die_flight[d].delete();
    end
    sts_expect.delete();
    bad_expect.delete();
    count_drops.delete();
    for (int k = 0; k < FOP_CLASSES; k++) begin
      cnt_cls[k] = 0;
    end
    for (int o = 0; o < FL_OPS; o++) begin
      cnt_op[o] = 0;
    end
    for (int r = 0; r < Requesters; r++) begin
      req_cur[r] = null;
      rx_cur[r]  = null;
      script_q[r].delete();
      req_valid_next[r] = 1'b0;
    end
    for (int c = 0; c < Channels; c++) begin
      chan_op[c] = null;
      if (sts_cur[c] != null && sts_beat[c] != 0) begin
        sts_cur[c] = null;
        s_fl_sts_tvalid_next[c] = 1'b0;
      end
    end
    outstanding = 0;
    data_open   = 0;
    for (int d = 0; d < Dies; d++) begin
      last_break[d] = cycle;
      last_pick[d]  = -1;
    end
    for (int c = 0; c < Channels; c++) begin
      exp_issue[c] = 1'b0;
      exp_done[c] = 1'b0;
      exp_done_late[c] = 1'b0;
    end
  endfunction

  function automatic void check_quiet();
    if (req_ready != '0 || m_fl_req_tvalid != '0 || s_fl_sts_tready != '0 || sts_valid != '0 || bad_valid ||
        nrg_issue_valid != '0 || nrg_done_valid != '0 || data_busy) begin
      fail("a port is active during reset");
    end
  endfunction

  function automatic void offer_in_reset(int r);
    if (rate[r] == 0 || req_cur[r] != null) begin
      return;
    end
    req_cur[r]  = random_op(r);
    req_beat[r] = 0;
    if (req_cur[r] != null) begin
      outstanding++;
      req_valid_next[r] = 1'b1;
      req_data_next[r]  = req_cur[r].beat(0);
      req_last_next[r]  = req_cur[r].hdr.unit_count == 0;
      req_cls_next[r]   = FOP_CLASS_W'(req_cur[r].cls);
      if (r == int'(FOP_REQ_PRG)) begin
        prg_retry_next = req_cur[r].retry;
      end
    end
  endfunction

  // one step per clock edge, on the values before it
  int data_open_q = 0;

  always @(posedge clk) begin
    bit in_reset;
    bit first_cycle;
    in_reset = !rst_n;
    req_valid_next = req_valid;
    req_data_next = req_data;
    req_last_next = req_last;
    req_cls_next = req_cls;
    prg_retry_next = prg_retry;
    s_fl_sts_tvalid_next = s_fl_sts_tvalid;
    s_fl_sts_tdata_next = s_fl_sts_tdata;
    s_fl_sts_tlast_next = s_fl_sts_tlast;
    first_cycle = first_after_reset;
    first_after_reset = 1'b0;
    cycle++;
    if (!in_reset && dump_active && dump_first < 0) begin
      dump_first = cycle;
    end
    if (cycle > CycleLimit) begin
      fail("cycle limit reached");
    end
    if (first_cycle) begin
      first_cycle_offers += $countones(req_valid);
    end

    if (in_reset) begin
      check_quiet();
    end else begin
      for (int c = 0; c < Channels; c++) begin
        channel_step(c);
      end
      for (int r = 0; r < Requesters; r++) begin
        delivery_step(r);
      end
      bad_step();
      count_step();
      for (int d = 0; d < Dies; d++) begin
        if (!surely_eligible(d)) begin
          last_break[d] = cycle;
        end
      end
      if (data_busy != (data_open_q != 0)) begin
        fail($sformatf("data_busy %0d with %0d data programs open", data_busy, data_open_q));
      end
      if ($countones(dut.g_channel[3].u_chan.u_queue.free_q) <= 1) begin
        pool_full_seen++;
      end
    end
    for (int c = 0; c < Channels; c++) begin
      status_step(c, in_reset);
    end
    for (int d = 0; d < Dies; d++) begin
      die_step(d);
    end
    for (int r = 0; r < Requesters; r++) begin
      if (in_reset) begin
        // a header offered during reset is present in the first cycle after it
        offer_in_reset(r);
      end else begin
        requester_step(r);
      end
    end
    if (!in_reset) begin
      event_step();
    end
    data_open_q = data_open;
    for (int c = 0; c < Channels; c++) begin
      m_fl_req_tready_next[c] = chance(tready_pct);
    end
    if (cycle % 64 == 0) begin
      prune_step();
    end

    // reset sequencing
    if (reset_left != 0) begin
      reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        first_after_reset = 1'b1;
      end
    end else if (reset_request != 0) begin
      reset_left = reset_request;
      reset_request = 0;
      begin_reset();
      rst_n <= 1'b0;
    end

    req_valid <= req_valid_next;
    req_data <= req_data_next;
    req_last <= req_last_next;
    req_cls <= req_cls_next;
    prg_retry <= prg_retry_next;
    s_fl_sts_tvalid <= s_fl_sts_tvalid_next;
    s_fl_sts_tdata <= s_fl_sts_tdata_next;
    s_fl_sts_tlast <= s_fl_sts_tlast_next;
    m_fl_req_tready <= m_fl_req_tready_next;
  end

  // phase control
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_rates(int jrnl, int hrd, int prg, int gc, int ers, int rcv);
    rate[FOP_REQ_JRNL] = jrnl;
    rate[FOP_REQ_HRD]  = hrd;
    rate[FOP_REQ_PRG]  = prg;
    rate[FOP_REQ_GC]   = gc;
    rate[FOP_REQ_ERS]  = ers;
    rate[FOP_REQ_RCV]  = rcv;
  endtask

  task automatic set_times(int rmin, int rmax, int pmin, int pmax, int smin, int smax, int emin,
                           int emax);
    read_min  = rmin;
    read_max  = rmax;
    prog_min  = pmin;
    prog_max  = pmax;
    slc_min   = smin;
    slc_max   = smax;
    erase_min = emin;
    erase_max = emax;
  endtask

  task automatic set_faults(int prog_pm, int erase_pm, int unc);
    prog_fail_pm = prog_pm;
    erase_fail_pm = erase_pm;
    unc_pm = unc;
  endtask

  function automatic bit sequencers_idle();
    for (int d = 0; d < Dies; d++) begin
      if (seq_q[d].size() != 0) begin
        return 1'b0;
      end
    end
    for (int c = 0; c < Channels; c++) begin
      if (sts_q[c].size() != 0 || sts_cur[c] != null || chan_op[c] != null) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain(string phase);
    longint start = cycle;
    set_rates(0, 0, 0, 0, 0, 0);
    while (outstanding != 0 || !sequencers_idle() || bad_expect.size() != 0 || sts_expect.size() != 0) begin
      if (cycle - start > DrainLimit) begin
        fail($sformatf(
             "%s did not drain: %0d operations, %0d statuses and %0d bad events outstanding",
             phase,
             outstanding,
             sts_expect.size(),
             bad_expect.size()
             ));
      end
      @(posedge clk);
    end
    wait_cycles(8);
    for (int k = 0; k < FOP_CLASSES; k++) begin
      if (seq_class_count[k] != '0) begin
        fail($sformatf("%s left class %0d count at %0d", phase, k, seq_class_count[k]));
      end
    end
    for (int d = 0; d < Dies; d++) begin
      if (die_wait[d].size() != 0 || die_flight[d].size() != 0) begin
        fail($sformatf("%s left operations on die %0d", phase, d));
      end
    end
    $display("tb_fop: %s done at cycle %0d, %0d statuses delivered", phase, cycle, delivered_total);
  endtask

  // an erase, then operations on its block and on other blocks of the same die
  task automatic phase_erase_then_program();
    FlOp erases[$];
    FlOp after[$];
    FlOp others[$];
    int dies[$];
    int passed;
    set_times(20, 40, 100, 200, 30, 60, 3000, 4000);
    set_faults(0, 0, 0);
    tready_pct  = 100;
    sts_gap_pct = 0;
    for (int i = 0; i < Dies; i += (Dies > 16) ? 5 : 1) begin
      dies.push_back(i);
    end
    foreach (dies[i]) begin
      FlOp item = make_op(FOP_REQ_ERS, dies[i], 3 + i % 4, FCLS_ERASE, FOP_ERASE, 0);
      erases.push_back(item);
      script_q[FOP_REQ_ERS].push_back(item);
    end
    while (erases[$].header_cycle < 0) begin
      @(posedge clk);
    end
    foreach (dies[i]) begin
      int  block = 3 + i % 4;
      FlOp item;
      item = make_op(FOP_REQ_PRG, dies[i], block, FCLS_HOST_PROG, FOP_PROGRAM, UNITS_PER_PAGE);
      after.push_back(item);
      script_q[FOP_REQ_PRG].push_back(item);
      item = make_op(FOP_REQ_HRD, dies[i], block, FCLS_HOST_READ, FOP_READ, 1);
      after.push_back(item);
      script_q[FOP_REQ_HRD].push_back(item);
      item = make_op(FOP_REQ_GC, dies[i], block, FCLS_GC, FOP_READ, 4);
      after.push_back(item);
      script_q[FOP_REQ_GC].push_back(item);
      item = make_op(FOP_REQ_JRNL, dies[i], block, FCLS_LOG, FOP_SLC_PROGRAM, UNITS_PER_PAGE);
      after.push_back(item);
      script_q[FOP_REQ_JRNL].push_back(item);
      item =
          make_op(FOP_REQ_PRG, dies[i], block + 100, FCLS_HOST_PROG, FOP_PROGRAM, UNITS_PER_PAGE);
      others.push_back(item);
      script_q[FOP_REQ_PRG].push_back(item);
      item = make_op(FOP_REQ_HRD, dies[i], block + 200, FCLS_HOST_READ, FOP_READ, 1);
      others.push_back(item);
      script_q[FOP_REQ_HRD].push_back(item);
    end
    drain("erase then program");
    foreach (after[i]) begin
      FlOp erase = erases[i/4];
      if (!held(after[i])) begin
        fail($sformatf("op %0d was accepted after its erase but not held", after[i].id));
      end
      if (after[i].issue_cycle <= erase.status_cycle) begin
        fail($sformatf("op %0d issued before its erase %0d finished", after[i].id, erase.id));
      end
    end
    // a die runs one operation at a time, so one of its two places beside the erase is free
    passed = 0;
    foreach (erases[i]) begin
      if (others[2*i].issue_cycle < erases[i].status_cycle || others[2*i+1].issue_cycle < erases[i].status_cycle) begin
        passed++;
      end
    end
    if (passed != erases.size()) begin
      fail($sformatf("other blocks passed the erase on only %0d of %0d dies", passed, erases.size()
           ));
    end
    if (held_issued < after.size()) begin
      fail("held operations were not issued");
    end
  endtask

  // log pages on dies whose data places are kept full
  task automatic phase_log_saturation();
    hot_dies.delete();
    hot_dies.push_back(5 % Dies);
    hot_dies.push_back((5 + Channels) % Dies);
    hot_dies.push_back((5 + 2 * Channels) % Dies);
    hot_dies.push_back(2 % Dies);
    set_times(400, 600, 600, 800, 40, 80, 600, 800);
    set_faults(0, 0, 0);
    tready_pct = 100;
    sts_gap_pct = 0;
    gap_pct = 0;
    log_one_per_die = 1'b1;
    prg_dump_class = 1'b0;
    block_span = 1024;
    log_beside_two_data = 0;
    log_latency_max = 0;
    set_rates(30, 40, 40, 40, 5, 0);
    wait_cycles(12000);
    drain("log saturation");
    if (log_beside_two_data == 0) begin
      fail("no log page was issued beside two data operations");
    end
    if (log_latency_max > LogLatencyLimit) begin
      fail($sformatf("a log page waited %0d cycles", log_latency_max));
    end
    $display("tb_fop: %0d log pages beside two data operations, longest wait %0d cycles",
             log_beside_two_data, log_latency_max);
    log_one_per_die = 1'b0;
    prg_dump_class  = 1'b1;
    hot_dies.delete();
    gap_pct = 20;
  endtask

  task automatic phase_random(string name, int cycles);
    set_times(10, 60, 50, 300, 20, 80, 100, 600);
    set_faults(50, 100, 20);
    tready_pct = 70;
    sts_gap_pct = 30;
    gap_pct = 20;
    block_span = 16;
    stray_pct = 1;
    set_rates(3, 6, 4, 4, 2, 2);
    wait_cycles(cycles);
    stray_pct = 0;
    drain(name);
  endtask

  // every requester on one channel, so descriptors and die queues run out
  task automatic phase_pool_full();
    hot_dies.delete();
    for (int d = 3; d < Dies; d += Channels) begin
      hot_dies.push_back(d);
    end
    set_times(100, 200, 300, 600, 50, 100, 300, 600);
    set_faults(20, 20, 20);
    tready_pct = 90;
    sts_gap_pct = 10;
    block_span = 8;
    pool_full_seen = 0;
    set_rates(10, 40, 30, 30, 10, 10);
    wait_cycles(8000);
    drain("pool full");
    if (pool_full_seen == 0) begin
      fail("the descriptor pool never filled");
    end
    hot_dies.delete();
  endtask

  task automatic phase_reset();
    set_times(10, 60, 100, 400, 20, 80, 500, 2000);
    set_faults(50, 100, 20);
    tready_pct = 80;
    sts_gap_pct = 20;
    block_span = 16;
    dropped_statuses = 0;
    first_cycle_offers = 0;
    for (int i = 0; i < 4; i++) begin
      set_rates(3, 6, 4, 4, 2, 2);
      wait_cycles(pick(1000, 3000));
      reset_request = pick(1, 4);
      while (reset_request != 0 || reset_left != 0) begin
        @(posedge clk);
      end
    end
    drain("reset");
    if (dropped_statuses == 0) begin
      fail("no status from before a reset reached the scheduler");
    end
    if (first_cycle_offers == 0) begin
      fail("no header was offered in the first cycle after a reset");
    end
    $display(
        "tb_fop: %0d statuses from before a reset dropped, %0d headers offered in the first cycle",
        dropped_statuses, first_cycle_offers);
  endtask

  // in a dump only erases, and what waits behind them in the erase list, stay queued
  function automatic bit dump_stuck(FlOp item);
    int die = int'(item.hdr.die);
    if (item.is_erase()) begin
      return 1'b1;
    end
    if (!held(item)) begin
      return 1'b0;
    end
    for (int i = 0; i < die_wait[die].size(); i++) begin
      if (die_wait[die][i].is_erase() && die_wait[die][i].header_cycle < item.header_cycle) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int dump_left();
    int stuck = 0;
    for (int d = 0; d < Dies; d++) begin
      for (int i = 0; i < die_wait[d].size(); i++) begin
        stuck += int'(dump_stuck(die_wait[d][i]));
      end
    end
    return outstanding - stuck;
  endfunction

  task automatic dump_settle(string phase);
    longint start = cycle;
    set_rates(0, 0, 0, 0, 0, 0);
    while (dump_left() != 0 || !sequencers_idle() || bad_expect.size() != 0 || sts_expect.size() != 0) begin
      if (cycle - start > DrainLimit) begin
        fail($sformatf(
             "%s did not settle: %0d operations outside the erase lists", phase, dump_left()));
      end
      @(posedge clk);
    end
    // long enough for a stopped erase to be issued and finish if the scheduler let it go
    wait_cycles(DumpSettleCycles);
    if (dump_left() != 0 || !sequencers_idle()) begin
      fail($sformatf("%s issued an operation after it had settled", phase));
    end
  endtask

  task automatic dump_reset();
    reset_request = 2;
    while (reset_request != 0 || reset_left != 0) begin
      @(posedge clk);
    end
  endtask

  task automatic start_dump();
    dump_active <= 1'b1;
    while (dump_first < 0) begin
      @(posedge clk);
    end
  endtask

  // erases in the queues when a dump starts, and erases that arrive after it, are never issued
  task automatic phase_dump();
    FlOp stopped[$];
    FlOp behind[$];
    FlOp running[$];
    FlOp others[$];
    int dies[$];
    int stuck;
    set_times(20, 40, 100, 200, 30, 60, 3000, 4000);
    set_faults(0, 0, 0);
    tready_pct  = 100;
    sts_gap_pct = 0;
    for (int i = 0; i < Dies; i += (Dies > 16) ? 3 : 1) begin
      dies.push_back(i);
    end

    // two erases fill the data places of each die
    foreach (dies[i]) begin
      for (int k = 0; k < DataPlaces; k++) begin
        FlOp item = make_op(FOP_REQ_ERS, dies[i], 10 + k, FCLS_ERASE, FOP_ERASE, 0);
        running.push_back(item);
        script_q[FOP_REQ_ERS].push_back(item);
      end
    end
    while (running[$].issue_cycle < 0) begin
      @(posedge clk);
    end

    // a third erase waits, with a read of its block behind it and work on other blocks
    foreach (dies[i]) begin
      FlOp item;
      item = make_op(FOP_REQ_ERS, dies[i], 20, FCLS_ERASE, FOP_ERASE, 0);
      stopped.push_back(item);
      script_q[FOP_REQ_ERS].push_back(item);
      item = make_op(FOP_REQ_PRG, dies[i], 30, FCLS_HOST_PROG, FOP_PROGRAM, UNITS_PER_PAGE);
      others.push_back(item);
      script_q[FOP_REQ_PRG].push_back(item);
      item = make_op(FOP_REQ_PRG, dies[i], 31, FCLS_LOG, FOP_SLC_PROGRAM, UNITS_PER_PAGE);
      others.push_back(item);
      script_q[FOP_REQ_PRG].push_back(item);
      item = make_op(FOP_REQ_GC, dies[i], 32, FCLS_GC, FOP_READ, 4);
      others.push_back(item);
      script_q[FOP_REQ_GC].push_back(item);
    end
    while (stopped[$].last_cycle < 0) begin
      @(posedge clk);
    end
    foreach (dies[i]) begin
      FlOp item = make_op(FOP_REQ_HRD, dies[i], 20, FCLS_HOST_READ, FOP_READ, 1);
      behind.push_back(item);
      script_q[FOP_REQ_HRD].push_back(item);
    end
    while (behind[$].last_cycle < 0 || others[$].last_cycle < 0) begin
      @(posedge clk);
    end
    wait_cycles(int'(PickLatency));
    foreach (stopped[i]) begin
      if (stopped[i].issue_cycle >= 0) begin
        fail($sformatf("erase %0d was issued beside two erases", stopped[i].id));
      end
    end
    start_dump();

    // erases granted before the dump can still arrive
    foreach (dies[i]) begin
      FlOp item = make_op(FOP_REQ_ERS, dies[i], 21, FCLS_ERASE, FOP_ERASE, 0);
      stopped.push_back(item);
      script_q[FOP_REQ_ERS].push_back(item);
    end
    while (stopped[$].last_cycle < 0) begin
      @(posedge clk);
    end
    dump_settle("dump with erases queued");
    foreach (stopped[i]) begin
      if (stopped[i].issue_cycle >= 0) begin
        fail($sformatf("erase %0d was issued in a dump", stopped[i].id));
      end
    end
    foreach (behind[i]) begin
      if (behind[i].issue_cycle >= 0 || !held(behind[i])) begin
        fail($sformatf("op %0d passed the stopped erase of its block", behind[i].id));
      end
    end
    foreach (others[i]) begin
      if (!others[i].delivered) begin
        fail($sformatf("op %0d on another block did not finish in a dump", others[i].id));
      end
    end
    stuck = outstanding;
    $display("tb_fop: dump with erases queued, %0d operations left in the erase lists", stuck);
    dump_reset();

    // random traffic and a dump at a random cycle
    set_times(10, 60, 50, 300, 20, 80, 100, 600);
    set_faults(50, 100, 20);
    tready_pct  = 70;
    sts_gap_pct = 30;
    block_span  = 16;
    for (int round = 0; round < 3; round++) begin
      set_rates(3, 6, 4, 4, 6, 2);
      wait_cycles(pick(500, 3000));
      start_dump();
      wait_cycles(pick(200, 2000));
      dump_settle("random dump");
      stuck = 0;
      for (int d = 0; d < Dies; d++) begin
        for (int i = 0; i < die_wait[d].size(); i++) begin
          stuck += int'(die_wait[d][i].is_erase());
        end
      end
      if (stuck == 0) begin
        fail("no erase was left queued by a random dump");
      end
      $display("tb_fop: random dump at cycle %0d left %0d erases queued", dump_first, stuck);
      dump_reset();
    end
    drain("after the dumps");
  endtask

  initial begin
    string phase;
    for (int r = 0; r < Requesters; r++) begin
      rate[r] = 0;
      req_ctx[r] = r * 1000;
    end
    for (int d = 0; d < Dies; d++) begin
      last_break[d] = 0;
      last_pick[d]  = -1;
    end
    if (!$value$plusargs("phase=%s", phase)) begin
      phase = "all";
    end
    $display("tb_fop: %0d dies, %0d descriptors per channel", Dies, fop_pool_depth(
             Cfg.dies_per_channel, Cfg.fop_queue_depth));
    reset_left = 4;
    @(posedge clk);
    while (reset_left != 0) begin
      @(posedge clk);
    end
    wait_cycles(2);
    if (phase == "all" || phase == "erase") phase_erase_then_program();
    if (phase == "all" || phase == "log") phase_log_saturation();
    if (phase == "all" || phase == "random") phase_random("random", 15000);
    if (phase == "all" || phase == "pool") phase_pool_full();
    if (phase == "all" || phase == "reset") phase_reset();
    if (phase == "all" || phase == "random") phase_random("random after reset", 5000);
    if (phase == "all" || phase == "dump") phase_dump();
    $display("tb_fop: %0d priority comparisons, %0d round-robin checks, %0d held operations issued",
             priority_checks, fairness_checks, held_issued);
    $display(
        "tb_fop: %0d stray statuses dropped, %0d issue and %0d done events, status stall at most %0d cycles",
        strays_sent, issue_events, done_events, sts_stall_max);
    $display("tb_fop: %0d retried GC programs charged when taken in", retry_issues);
    if (phase == "all" && retry_issues == 0) begin
      fail("no retried GC program was taken in");
    end
    $display("PASS tb_fop");
    $finish;
  end

endmodule
