// Unit testbench of kt_tree against a reference tree walk.
module tb;
  import kt_pkg::*;

  localparam int Latency = KT_TREE_LEVELS;
  localparam int Nodes = KT_TREE_NODES;
  localparam int PoolSize = 8;

  typedef struct {
    longint      cycle;
    kt_verdict_t vrd;
  } expect_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                            clk;
  logic                            rst_n;
  kt_tree_in_t                     in;
  logic                            vrd_valid;
  kt_verdict_t                     vrd;
  logic                            node_we;
  logic                            node_bank;
  logic        [KT_NODE_IDX_W-1:0] node_idx;
  kt_node_t                        node_wdata;
  logic                            node_rbank;
  logic        [KT_NODE_IDX_W-1:0] node_ridx;
  kt_node_t                        node_rdata;

  kt_tree dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_i        (in),
      .vrd_valid_o (vrd_valid),
      .vrd_o       (vrd),
      .node_we_i   (node_we),
      .node_bank_i (node_bank),
      .node_idx_i  (node_idx),
      .node_wdata_i(node_wdata),
      .node_rbank_i(node_rbank),
      .node_ridx_i (node_ridx),
      .node_rdata_o(node_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // REFERENCE TREE
  // ---------------------------------------------------------------------------
  kt_node_t                model            [             2] [   Nodes];
  bit                      written          [             2] [   Nodes];
  logic     [KT_THR_W-1:0] pool             [             2] [PoolSize];

  int                      errors;
  int                      checked;
  int                      reads_checked;
  int                      masked_reads;
  int                      fsel_seen        [   KT_FEATURES];
  int                      leaf_level       [KT_TREE_LEVELS];
  int                      equal_seen;
  int                      no_program_seen;
  int                      switches_seen;
  int                      busy_writes_seen;
  longint                  cycle;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Walk from the root: feature >= threshold goes to 2i + 2, else 2i + 1
  function automatic void walk(logic bank, kt_feat_vec_t feat, output logic [KT_CLASS_W-1:0] cls,
                               output logic [KT_ACTION_W-1:0] action);
    int       index;
    kt_node_t node;
    int       feature;
    index = 0;
    for (int level = 0; level < KT_TREE_LEVELS; level++) begin
      node = model[bank][index];
      if (!written[bank][index])
        fail($sformatf("walk reaches unwritten node %0d of bank %0d", index, bank));
      if (node.leaf || level == KT_TREE_LEVELS - 1) begin
        cls    = node.thr[3:0];
        action = node.thr[5:4];
        leaf_level[level]++;
        return;
      end
      feature = (node.fsel <= 12) ? int'(feat[node.fsel]) : 0;
      fsel_seen[node.fsel]++;
      if (feature == int'(node.thr)) equal_seen++;
      index = 2 * index + 1 + ((feature >= int'(node.thr)) ? 1 : 0);
    end
  endfunction

  // A level-7 node reads back as a leaf with FSEL 0 and THR {10'b0, action, class}
  function automatic kt_node_t read_view(logic bank, int index);
    kt_node_t node;
    node = model[bank][index];
    if (index < (1 << (KT_TREE_LEVELS - 1)) - 1) return node;
    return '{leaf: 1'b1, fsel: '0, thr: {10'b0, node.thr[5:4], node.thr[3:0]}};
  endfunction

  function automatic kt_verdict_t expected(kt_tree_in_t packet);
    kt_verdict_t result;
    result = packet.vrd;
    result.flags.bank = packet.bank;
    result.flags.no_program = !packet.bank_valid;
    if (packet.bank_valid) begin
      walk(packet.bank, packet.feat, result.cls, result.action);
    end else begin
      result.cls    = '0;
      result.action = '0;
      no_program_seen++;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  expect_t pending    [$];
  int      in_flight  [2];  // packets on each bank between input and verdict
  logic    last_bank;
  bit      last_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      in_flight  = '{0, 0};
      last_valid = 0;
      if (vrd_valid !== 1'b0) fail("verdict valid in reset");
    end else begin
      cycle++;

      // Verdicts
      if (vrd_valid === 1'b1) begin
        if (pending.size() == 0) begin
          fail("verdict without a packet");
        end else begin
          expect_t exp;
          exp = pending.pop_front();
          checked++;
          if (exp.cycle + Latency != cycle)
            fail($sformatf("verdict after %0d cycles", cycle - exp.cycle));
          if (vrd !== exp.vrd) fail($sformatf("verdict %h, model %h", vrd, exp.vrd));
          if (exp.vrd.flags.no_program == 1'b0) in_flight[exp.vrd.flags.bank]--;
        end
      end else if (vrd_valid !== 1'b0) begin
        fail("verdict valid unknown");
      end else if (pending.size() != 0 && pending[0].cycle + Latency <= cycle) begin
        fail("verdict missing");
        void'(pending.pop_front());
      end

      // Read-back sees the nodes before this cycle's write
      if (node_ridx == 8'd255) begin
        if (node_rdata !== '0) fail("read of index 255 is not zero");
      end else if (written[node_rbank][node_ridx]) begin
        kt_node_t view;
        view = read_view(node_rbank, int'(node_ridx));
        reads_checked++;
        if (view !== model[node_rbank][node_ridx]) masked_reads++;
        if (node_rdata !== view) begin
          fail($sformatf(
               "read bank %0d node %0d gives %h, model %h", node_rbank, node_ridx, node_rdata, view
               ));
        end
      end

      // Packets
      if (in.valid) begin
        expect_t exp;
        exp.cycle = cycle;
        exp.vrd   = expected(in);
        pending.push_back(exp);
        if (in.bank_valid) begin
          in_flight[in.bank]++;
          if (last_valid && last_bank != in.bank) switches_seen++;
        end
        last_valid = in.bank_valid;
        last_bank  = in.bank;
      end else begin
        last_valid = 0;
      end

      // Node writes
      if (node_we) begin
        if (in_flight[!node_bank] != 0) busy_writes_seen++;
        if (node_idx != 8'd255) begin
          model[node_bank][node_idx]   = node_wdata;
          written[node_bank][node_idx] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS (changes on the falling edge)
  // ---------------------------------------------------------------------------
  // Programs waiting to be written, one node per cycle
  typedef struct {
    logic                     bank;
    logic [KT_NODE_IDX_W-1:0] idx;
    kt_node_t                 node;
  } write_t;

  write_t writes    [$];
  logic   bank_valid[2];
  bit     writing   [2];

  function automatic logic [KT_THR_W-1:0] pick_value(logic bank);
    case ($urandom_range(
        0, 5
    ))
      0: return '0;
      1: return '1;
      2: return KT_THR_W'($urandom());
      3: return pool[bank][$urandom_range(0, PoolSize-1)] + 1'b1;
      default: return pool[bank][$urandom_range(0, PoolSize-1)];
    endcase
  endfunction

  function automatic void new_pool(logic bank);
    for (int i = 0; i < PoolSize; i++) pool[bank][i] = KT_THR_W'($urandom());
    pool[bank][0] = '0;
    pool[bank][1] = '1;
  endfunction

  function automatic kt_node_t random_node(logic bank, int level, int leaf_percent);
    kt_node_t node;
    node.leaf = ($urandom_range(0, 99) < leaf_percent);
    node.fsel = KT_FSEL_W'($urandom_range(0, KT_FEATURES - 1));
    node.thr  = pick_value(bank);
    if (node.leaf || level == KT_TREE_LEVELS - 1) node.thr = KT_THR_W'($urandom());
    return node;
  endfunction

  // Queue a program whose leaves lie on levels up to depth. A full-depth
  // program writes every node, a shallow one only the nodes a walk can reach.
  function automatic void queue_program(logic bank, int depth);
    bit reachable[Nodes];
    write_t w;
    new_pool(bank);
    for (int i = 0; i < Nodes; i++) reachable[i] = (i == 0) || (depth == KT_TREE_LEVELS - 1);
    for (int i = 0; i < Nodes; i++) begin
      int level;
      level = $clog2(i + 2) - 1;
      if (!reachable[i]) continue;
      w.bank = bank;
      w.idx  = KT_NODE_IDX_W'(i);
      w.node = random_node(bank, level, (level >= depth) ? 100 : (level >= 3 ? 10 : 0));
      if (level == KT_TREE_LEVELS - 1) w.node.leaf = 1'($urandom());
      if (w.node.leaf == 1'b0 && level < KT_TREE_LEVELS - 1) begin
        reachable[2*i+1] = 1'b1;
        reachable[2*i+2] = 1'b1;
      end
      writes.push_back(w);
    end
    writing[bank] = 1'b1;
  endfunction

  function automatic kt_tree_in_t random_packet(logic bank, logic valid_bank);
    kt_tree_in_t packet;
    packet.valid      = 1'b1;
    packet.bank       = bank;
    packet.bank_valid = valid_bank;
    for (int f = 0; f < KT_FEATURES; f++) packet.feat[f] = pick_value(bank);
    for (int f = FEAT_FLAGS + 1; f < KT_FEATURES; f++)
    packet.feat[f] = KT_SAMPLE_W'($urandom()) | 16'h1;
    for (int w = 0; w < 2; w++) packet.vrd[w*32+:32] = $urandom();
    return packet;
  endfunction

  // One cycle of traffic and programming. A write goes only to a bank that
  // no packet in the tree or at its input uses, as the register unit ensures.
  task automatic step(int packet_percent, int read_percent);
    logic bank;
    in.valid = 1'b0;
    node_we  = 1'b0;
    if ($urandom_range(0, 99) < packet_percent) begin
      if (bank_valid[0] && bank_valid[1] && !writing[0] && !writing[1]) bank = 1'($urandom());
      else if (bank_valid[1] && !writing[1]) bank = 1'b1;
      else if (bank_valid[0] && !writing[0]) bank = 1'b0;
      else bank = 1'($urandom());
      in = random_packet(bank, bank_valid[bank] && !writing[bank]);
    end
    if (writes.size() != 0) begin
      write_t w;
      w = writes[0];
      if (in_flight[w.bank] == 0 && !(in.valid && in.bank_valid && in.bank == w.bank)) begin
        void'(writes.pop_front());
        node_we    = 1'b1;
        node_bank  = w.bank;
        node_idx   = w.idx;
        node_wdata = w.node;
        if (writes.size() == 0 || writes[0].bank != w.bank) begin
          writing[w.bank]    = 1'b0;
          bank_valid[w.bank] = 1'b1;
        end
      end
    end
    if ($urandom_range(0, 99) < read_percent) begin
      node_rbank = 1'($urandom());
      node_ridx = ($urandom_range(0, 49) == 0) ? 8'd255 :
          KT_NODE_IDX_W'($urandom_range(0, Nodes - 1));
    end
    @(negedge clk);
  endtask

  task automatic run(int cycles, int packet_percent, int read_percent);
    repeat (cycles) step(packet_percent, read_percent);
  endtask

  // Every node of both banks through the read port
  task automatic read_all();
    in.valid = 1'b0;
    node_we  = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i <= Nodes; i++) begin
        node_rbank = 1'(b);
        node_ridx  = KT_NODE_IDX_W'(i);
        @(negedge clk);
      end
    end
  endtask

  task automatic drain_writes(int packet_percent);
    while (writes.size() != 0) step(packet_percent, 30);
  endtask

  int cycles;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    in         = '0;
    node_we    = 1'b0;
    node_bank  = 1'b0;
    node_idx   = '0;
    node_wdata = '0;
    node_rbank = 1'b0;
    node_ridx  = '0;
    bank_valid = '{1'b0, 1'b0};
    writing    = '{1'b0, 1'b0};
    errors     = 0;
    cycle      = 0;
    new_pool(1'b0);
    new_pool(1'b1);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // NO PROGRAM, BACK TO BACK FROM THE FIRST CYCLE
    run(40, 100, 0);

    // PROGRAMS OF EVERY DEPTH IN BANK 1 WHILE UNPROGRAMMED TRAFFIC FLOWS
    for (int depth = 0; depth < KT_TREE_LEVELS; depth++) begin
      bank_valid[1] = 1'b0;
      queue_program(1'b1, depth);
      drain_writes(80);
      run(200, 90, 20);
    end

    // FULL PROGRAM IN BANK 0 WHILE BANK 1 TRAFFIC FLOWS, THEN BOTH BANKS
    bank_valid[0] = 1'b0;
    queue_program(1'b0, KT_TREE_LEVELS - 1);
    drain_writes(90);
    run(2000, 100, 20);

    // RANDOM MIX: REPROGRAM A BANK WHILE THE OTHER CARRIES TRAFFIC
    for (int round = 0; round < cycles / 2000; round++) begin
      logic bank;
      bank = 1'($urandom());
      queue_program(bank, $urandom_range(0, KT_TREE_LEVELS - 1));
      drain_writes($urandom_range(50, 100));
      run(1500, $urandom_range(60, 100), 30);
    end

    // WRITE TO INDEX 255 IS DROPPED
    writes.push_back('{1'b0, 8'd255, kt_node_t'('1)});
    writing[0] = 1'b1;
    drain_writes(0);
    read_all();

    // RESET IN MID-TRAFFIC KEEPS THE NODES
    run(5, 100, 0);
    rst_n = 1'b0;
    in    = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    run(300, 100, 100);
    run(Latency + 2, 0, 0);
    read_all();

    // SUMMARY
    for (int f = 0; f < KT_FEATURES; f++) begin
      if (fsel_seen[f] == 0) fail($sformatf("feature select %0d never tested", f));
    end
    for (int l = 0; l < KT_TREE_LEVELS; l++) begin
      if (leaf_level[l] == 0) fail($sformatf("no leaf reached on level %0d", l));
    end
    if (equal_seen == 0) fail("no feature equal to its threshold");
    if (no_program_seen == 0) fail("no packet without a program");
    if (switches_seen == 0) fail("no bank switch between back-to-back packets");
    if (busy_writes_seen == 0) fail("no node write while the other bank is busy");
    if (reads_checked == 0) fail("no read-back checked");
    if (masked_reads == 0) fail("no level-7 read-back that differs from the written word");
    $display(
        "tree: %0d verdicts, %0d reads (%0d masked), %0d equal compares, %0d bank switches, %0d busy writes",
        checked, reads_checked, masked_reads, equal_seen, switches_seen, busy_writes_seen);
    if (errors != 0) begin
      $display("%0d passed, %0d failed", 0, 1);
      $fatal(1, "tree: %0d errors", errors);
    end
    $display("%0d passed, %0d failed", 1, 0);
    $finish;
  end

endmodule
