module tb #(
    parameter int VLEN = 256,
    parameter int LANES = 2,
    parameter int BANKS = 4,
    parameter int ELEN = 64,
    parameter int NR = 5,
    parameter int NW = 2,
    parameter int UNDO_DEPTH = 32,
    parameter int NREGS = 32
);

  // GEOMETRY AND FIELDS
  localparam int VL_W = $clog2(VLEN) + 1;
  localparam int TAG_W = 3;
  localparam int REG_W = 5;
  localparam int ADDR_W = 64;
  localparam int CAUSE_W = 5;
  localparam int RANDOM_CYCLES = 40000;

  localparam int TAG_LSB = 0;
  localparam int STORE_LSB = TAG_LSB + TAG_W;
  localparam int CLASS_LSB = STORE_LSB + 1;
  localparam int FOF_LSB = CLASS_LSB + 3;
  localparam int ORDERED_LSB = FOF_LSB + 1;
  localparam int VM_LSB = ORDERED_LSB + 1;
  localparam int NF_LSB = VM_LSB + 1;
  localparam int EEW_LSB = NF_LSB + 3;
  localparam int EMUL_LSB = EEW_LSB + 3;
  localparam int IDX_EEW_LSB = EMUL_LSB + 3;
  localparam int IDX_EMUL_LSB = IDX_EEW_LSB + 3;
  localparam int VD_LSB = IDX_EMUL_LSB + 3;
  localparam int VS2_LSB = VD_LSB + REG_W;
  localparam int EVL_LSB = VS2_LSB + REG_W;
  localparam int VSTART_LSB = EVL_LSB + VL_W;
  localparam int BASE_LSB = VSTART_LSB + VL_W;
  localparam int STRIDE_LSB = BASE_LSB + ADDR_W;
  localparam int DESC_W = STRIDE_LSB + ADDR_W;

  // Classes and causes as the specification numbers them
  localparam int UNIT = 0;
  localparam int STRIDED = 1;
  localparam int INDEXED = 2;
  localparam int WHOLE = 3;
  localparam int MASK = 4;
  localparam int RESERVED = 16;
  localparam int VILL = 1;
  localparam int SEW = 2;
  localparam int EMUL = 3;
  localparam int ALIGN = 4;
  localparam int OVERLAP = 17;
  localparam int VL = 5;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic store;
    logic [1:0] mop;
    logic [4:0] vs2;
    logic [2:0] nf;
    logic mew;
    logic [2:0] width;
    logic [2:0] vsew;
    logic [2:0] vlmul;
    logic vill;
    logic [VL_W-1:0] vl;
    logic [VL_W-1:0] vstart;
    logic vm;
    logic [4:0] vd;
    logic [ADDR_W-1:0] base;
    logic [ADDR_W-1:0] stride;
  } issue_t;

  typedef struct {
    int cause;
    logic [DESC_W-1:0] desc;
  } expect_t;

  // Load, store and done status codes as the specification numbers them
  localparam int COMPLETE = 0;
  localparam int FAULT = 1;
  localparam int TRIM = 2;
  localparam int ERROR = 3;

  typedef struct {
    int id;
    int tag;
    bit lsu;
    bit store;
    bit legal;  // has a body and no error, so goes to a pipe
    issue_t issue;
    expect_t want;
    int issued_at;
    bit committed;
    bit done;
    int done_at;
    int status;
    int index;
    bit dispatched;
    int walked_at;
    bit known;
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
  } record_t;

  typedef struct {
    bit busy;
    int id;
    int tag;
    int wait_cycles;
    bit walked;
    bit offer;
    int status;
    int index;
    int cause;
  } pipe_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Inputs, driven at the falling edge
  logic s_iss_valid = 1'b0;
  issue_t drive;
  logic s_cmt_valid = 1'b0;
  logic [TAG_W-1:0] s_cmt_tag = '0;
  logic s_kill_valid = 1'b0;
  logic [TAG_W-1:0] s_kill_tag = '0;
  logic s_kill_fault = 1'b0;
  logic m_load_ready = 1'b0;
  logic m_store_ready = 1'b0;
  logic s_walk_valid = 1'b0;
  logic [TAG_W-1:0] s_walk_tag = '0;
  logic s_load_done_valid = 1'b0;
  logic [TAG_W-1:0] s_load_done_tag = '0;
  logic [1:0] s_load_done_status = '0;
  logic [VL_W-1:0] s_load_done_index = '0;
  logic [CAUSE_W-1:0] s_load_done_cause = '0;
  logic s_store_done_valid = 1'b0;
  logic [TAG_W-1:0] s_store_done_tag = '0;
  logic [1:0] s_store_done_status = '0;
  logic [VL_W-1:0] s_store_done_index = '0;
  logic [CAUSE_W-1:0] s_store_done_cause = '0;

  wire s_iss_ready;
  wire s_kill_ready;
  wire m_load_valid;
  wire [DESC_W-1:0] m_load_desc;
  wire m_store_valid;
  wire [DESC_W-1:0] m_store_desc;
  wire [ADDR_W-1:0] m_store_lo;
  wire [ADDR_W-1:0] m_store_hi;
  wire m_store_known;
  wire s_load_done_ready;
  wire s_store_done_ready;
  wire m_done_valid;
  wire [TAG_W-1:0] m_done_tag;
  wire [1:0] m_done_status;
  wire [VL_W-1:0] m_done_index;
  wire [CAUSE_W-1:0] m_done_cause;
  wire m_store_pending;
  wire m_busy;

  dvr_lsu_iq #(
      .VLEN (VLEN),
      .LANES(LANES),
      .ELEN (ELEN)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_iss_valid(s_iss_valid),
      .s_iss_ready(s_iss_ready),
      .s_iss_tag(drive.tag),
      .s_iss_store(drive.store),
      .s_iss_mop(drive.mop),
      .s_iss_vs2(drive.vs2),
      .s_iss_nf(drive.nf),
      .s_iss_mew(drive.mew),
      .s_iss_width(drive.width),
      .s_iss_vsew(drive.vsew),
      .s_iss_vlmul(drive.vlmul),
      .s_iss_vill(drive.vill),
      .s_iss_vl(drive.vl),
      .s_iss_vstart(drive.vstart),
      .s_iss_vm(drive.vm),
      .s_iss_vd(drive.vd),
      .s_iss_base(drive.base),
      .s_iss_stride(drive.stride),
      .s_cmt_valid(s_cmt_valid),
      .s_cmt_tag(s_cmt_tag),
      .s_kill_valid(s_kill_valid),
      .s_kill_ready(s_kill_ready),
      .s_kill_tag(s_kill_tag),
      .s_kill_fault(s_kill_fault),
      .m_load_valid(m_load_valid),
      .m_load_ready(m_load_ready),
      .m_load_desc(m_load_desc),
      .m_store_valid(m_store_valid),
      .m_store_ready(m_store_ready),
      .m_store_desc(m_store_desc),
      .m_store_lo(m_store_lo),
      .m_store_hi(m_store_hi),
      .m_store_known(m_store_known),
      .s_walk_valid(s_walk_valid),
      .s_walk_tag(s_walk_tag),
      .s_load_done_valid(s_load_done_valid),
      .s_load_done_ready(s_load_done_ready),
      .s_load_done_tag(s_load_done_tag),
      .s_load_done_status(s_load_done_status),
      .s_load_done_index(s_load_done_index),
      .s_load_done_cause(s_load_done_cause),
      .s_store_done_valid(s_store_done_valid),
      .s_store_done_ready(s_store_done_ready),
      .s_store_done_tag(s_store_done_tag),
      .s_store_done_status(s_store_done_status),
      .s_store_done_index(s_store_done_index),
      .s_store_done_cause(s_store_done_cause),
      .m_done_valid(m_done_valid),
      .m_done_tag(m_done_tag),
      .m_done_status(m_done_status),
      .m_done_index(m_done_index),
      .m_done_cause(m_done_cause),
      .m_store_pending(m_store_pending),
      .m_busy(m_busy)
  );


  // REFERENCE DECODE
  // Written from the decode tables of the specification, in eighths of a
  // register so that no log2 arithmetic is shared with the design.

  `include "lsu_reference.svh"

  // REFERENCE RANGE
  // The byte range of elements vstart to evl - 1 with all their fields,
  // from the element address table, in exact arithmetic so that a range
  // past either end of the address space shows.
  typedef logic signed [127:0] wide_t;

  function automatic wide_t element_address(issue_t t, logic [DESC_W-1:0] d, int i, int f);
    wide_t base = wide_t'({64'd0, t.base});
    int bytes = 1 << d[EEW_LSB+:3];
    int fields = d[NF_LSB+:3] + 1;
    case (int'(d[CLASS_LSB+:3]))
      UNIT: return base + wide_t'((i * fields + f) * bytes);
      STRIDED: return base + wide_t'(i) * wide_t'($signed(t.stride)) + wide_t'(f * bytes);
      WHOLE: return base + wide_t'(i * bytes);
      default: return base + wide_t'(i);
    endcase
  endfunction

  function automatic void reference_range(input issue_t t, input expect_t w, output bit known,
                                          output logic [ADDR_W-1:0] lo,
                                          output logic [ADDR_W-1:0] hi);
    logic [DESC_W-1:0] d = w.desc;
    int first = int'(d[VSTART_LSB+:VL_W]);
    int last = int'(d[EVL_LSB+:VL_W]) - 1;
    int fields = d[NF_LSB+:3] + 1;
    int bytes = 1 << d[EEW_LSB+:3];
    wide_t low;
    wide_t high;
    wide_t a;
    wide_t b;
    a = element_address(t, d, first, 0);
    b = element_address(t, d, last, 0);
    low = (a < b) ? a : b;
    a = element_address(t, d, first, fields - 1);
    b = element_address(t, d, last, fields - 1);
    high = ((a > b) ? a : b) + wide_t'(bytes - 1);
    known = (int'(d[CLASS_LSB+:3]) != INDEXED) && low >= 0 && high < (wide_t'(1) <<< 64);
    lo = low[ADDR_W-1:0];
    hi = high[ADDR_W-1:0];
  endfunction

  // Mostly legal instructions with bases in a few kilobytes, so that ranges
  // meet often, and now and then a base near the top of the address space.
  function automatic issue_t iq_issue(int tag);
    issue_t t;
    int tries = 0;
    int pick;
    bit want_legal = ($urandom_range(0, 99) < 80);
    expect_t w;
    do begin
      t = random_issue();
      w = reference(t);
      tries++;
    end while (want_legal && w.cause != 0 && tries < 100);
    t.tag = TAG_W'(tag);
    pick  = $urandom_range(0, 19);
    if (pick == 0) t.base = 64'hFFFF_FFFF_FFFF_F000 + 64'($urandom_range(0, 4095));
    else if (pick == 1) t.base = {$urandom, $urandom};
    else t.base = 64'h10000 + 64'($urandom_range(0, 7)) * 64'h1000 + 64'($urandom_range(0, 255));
    pick = $urandom_range(0, 9);
    if (pick < 5) t.stride = 64'($signed($urandom_range(0, 512)) - 256);
    else if (pick < 6) t.stride = '0;
    else if (pick < 8) t.stride = 64'($urandom_range(0, 8)) << $urandom_range(3, 14);
    else t.stride = {$urandom, $urandom};
    pick = $urandom_range(0, 19);
    if (pick < 14) t.vstart = '0;
    else if (pick < 19) t.vstart = VL_W'($urandom_range(0, int'(t.vl)));
    else t.vstart = VL_W'(VLEN);
    return t;
  endfunction

  // ISSUER, PIPES AND REFERENCE STATE
  int cycle = 0;
  bit trace = $test$plusargs("trace");
  int errors = 0;
  record_t prog[$];  // program order: uncommitted, and committed stores not yet done
  int next_id = 0;
  int next_tag = 0;
  pipe_t load_pipe;
  pipe_t store_pipe;
  bit own_next = 1'b0;  // own report made in the next cycle
  int own_tag;
  int own_status;
  int own_cause;
  bit expect_done = 1'b0;  // report due in the next cycle
  int expect_tag;
  int expect_status;
  int expect_index;
  int expect_cause;
  bit kill_younger = 1'b0;  // a committed store faulted
  bit issue_taken = 1'b0;
  bit offer_stale = 1'b0;
  bit first_after_reset = 1'b0;

  // Rates in percent, changed in phases
  int issue_rate = 60;
  int commit_rate = 50;
  int early_rate = 50;
  int ready_rate = 70;
  int kill_permille = 15;
  int pipe_wait_max = 12;

  // Counts that the pass needs
  int reports[4];
  int own_reports = 0;
  int empty_reports = 0;
  int early_commits = 0;
  int pending_cycles = 0;
  int kills = 0;
  int faults = 0;
  int store_fault_kills = 0;
  int load_passed_store = 0;
  int load_dispatches = 0;
  int store_dispatches = 0;
  int both_dispatches = 0;
  int unknown_stores = 0;
  int lost_arbitration = 0;
  int issue_kill_meets = 0;
  int reset_issues = 0;
  int commits = 0;

  function automatic int find_tag(int tag);
    foreach (prog[i]) if (prog[i].tag == tag) return i;
    return -1;
  endfunction

  function automatic int first_uncommitted();
    foreach (prog[i]) if (!prog[i].committed) return i;
    return -1;
  endfunction

  function automatic int held_entries();
    int n = 0;
    foreach (prog[i]) if (prog[i].lsu && !prog[i].done) n++;
    return n;
  endfunction

  function automatic bit store_pending();
    foreach (prog[i])
    if (prog[i].lsu && prog[i].store && prog[i].committed && !prog[i].done) return 1;
    return 0;
  endfunction

  function automatic void retire();
    for (int i = prog.size() - 1; i >= 0; i--) begin
      if (prog[i].committed && (!prog[i].lsu || prog[i].done)) prog.delete(i);
    end
  endfunction

  function automatic bit meets(record_t a, record_t b);
    return a.lo <= b.hi && b.lo <= a.hi;
  endfunction

  function automatic void fail(string text);
    $display("ERROR: cycle %0d: %s", cycle, text);
    errors++;
  endfunction

  function automatic void reset_model();
    prog.delete();
    next_tag = 0;
    load_pipe = '{default: 0};
    store_pipe = '{default: 0};
    own_next = 1'b0;
    expect_done = 1'b0;
    kill_younger = 1'b0;
    issue_taken = 1'b0;
  endfunction

  // MONITOR
  // Samples every port at the rising edge and checks it against the state
  // the earlier cycles left, then applies this cycle's handshakes.
  always @(posedge clk) begin
    bit killed[8];
    int kill_at;
    bit own_now;
    bit load_take;
    bit store_take;
    int i;

    if (!rst_n) begin
      if (s_iss_ready || s_kill_ready || m_load_valid || m_store_valid || m_done_valid
          || s_load_done_ready || s_store_done_ready || m_store_pending || m_busy)
        fail("a ready, valid or status output is high in reset");
      reset_model();
    end else begin
      // Committed store pending, from the state before this cycle's events
      if (m_store_pending !== store_pending())
        fail($sformatf("store pending %0d, expected %0d", m_store_pending, store_pending()));
      if (m_store_pending) pending_cycles++;

      // Done report
      if (m_done_valid !== expect_done) begin
        fail($sformatf(
             "done valid %0d, expected %0d (tag %0d)", m_done_valid, expect_done, expect_tag));
      end else if (expect_done && (m_done_tag != expect_tag || m_done_status != expect_status
                   || m_done_index != expect_index || m_done_cause != expect_cause)) begin
        fail($sformatf(
             "done tag %0d status %0d index %0d cause %0d, expected %0d %0d %0d %0d",
             m_done_tag,
             m_done_status,
             m_done_index,
             m_done_cause,
             expect_tag,
             expect_status,
             expect_index,
             expect_cause
             ));
      end
      if (expect_done) begin
        i = find_tag(expect_tag);
        if (i < 0 || !prog[i].lsu || prog[i].done) begin
          fail($sformatf("done report of tag %0d, which has no instruction waiting", expect_tag));
        end else begin
          prog[i].done = 1'b1;
          prog[i].done_at = cycle;
          prog[i].status = expect_status;
          prog[i].index = expect_index;
          reports[expect_status]++;
          if (prog[i].committed && expect_status == FAULT) kill_younger = 1'b1;
        end
        retire();
      end

      // Issue ready and busy, with the entry of this cycle's report free
      if (s_iss_ready !== (!s_kill_valid && held_entries() < 8))
        fail($sformatf(
             "issue ready %0d with %0d entries held, kill %0d",
             s_iss_ready,
             held_entries(),
             s_kill_valid
             ));
      if (m_busy !== (held_entries() != 0))
        fail($sformatf("busy %0d with %0d entries held", m_busy, held_entries()));
      if (s_kill_ready !== 1'b1) fail("kill not ready out of reset");

      // What this cycle's kill drops
      kill_at = prog.size();
      killed  = '{default: 0};
      if (s_kill_valid) begin
        kill_at = find_tag(s_kill_tag);
        if (kill_at < 0 || prog[kill_at].committed) begin
          fail($sformatf("testbench kill of tag %0d, not in flight", s_kill_tag));
          kill_at = prog.size();
        end
        for (int j = kill_at; j < prog.size(); j++) killed[prog[j].tag] = 1'b1;
        if (s_kill_fault) killed[s_kill_tag] = 1'b0;
        if (s_iss_valid) issue_kill_meets++;
      end

      // Done arbitration: own report, then the load pipe, then the store pipe
      own_now = own_next && !killed[own_tag];
      load_take = s_load_done_valid && s_load_done_ready;
      store_take = s_store_done_valid && s_store_done_ready;
      if (s_load_done_ready !== !own_now) fail("load pipe report ready differs from the priority");
      if (s_store_done_ready !== (!own_now && !s_load_done_valid))
        fail("store pipe report ready differs from the priority");
      if ((s_load_done_valid && !s_load_done_ready) || (s_store_done_valid && !s_store_done_ready))
        lost_arbitration++;
      expect_done = 1'b0;
      if (own_now) begin
        expect_done = 1'b1;
        expect_tag = own_tag;
        expect_status = own_status;
        expect_index = 0;
        expect_cause = own_cause;
        own_reports++;
        if (own_status == COMPLETE) empty_reports++;
      end else if (load_take && !killed[s_load_done_tag]) begin
        expect_done = 1'b1;
        expect_tag = s_load_done_tag;
        expect_status = s_load_done_status;
        expect_index = s_load_done_index;
        expect_cause = s_load_done_cause;
      end else if (store_take && !killed[s_store_done_tag]) begin
        expect_done = 1'b1;
        expect_tag = s_store_done_tag;
        expect_status = s_store_done_status;
        expect_index = s_store_done_index;
        expect_cause = s_store_done_cause;
      end
      if (load_take) load_pipe = '{default: 0};
      if (store_take) store_pipe = '{default: 0};
      own_next = 1'b0;

      // Dispatch
      if (s_kill_valid && (m_load_valid || m_store_valid)) fail("dispatch offered in a kill cycle");
      if (m_load_valid && m_load_ready && m_store_valid && m_store_ready) both_dispatches++;
      if (m_load_valid && m_load_ready) check_load_dispatch();
      if (m_store_valid && m_store_ready) check_store_dispatch();

      // Store walk
      if (s_walk_valid) begin
        i = find_tag(s_walk_tag);
        if (i >= 0) prog[i].walked_at = cycle;
        store_pipe.walked = 1'b1;
        store_pipe.wait_cycles = $urandom_range(0, pipe_wait_max);
      end

      // Issue
      issue_taken = s_iss_valid && s_iss_ready;
      if (issue_taken) begin
        if (first_after_reset) reset_issues++;
        add_issue();
      end
      first_after_reset = 1'b0;

      if (trace)
        $display(
            "%0d: iss %0d/%0d tag %0d cmt %0d/%0d kill %0d/%0d f%0d oldest %0d prog %0d",
            cycle,
            s_iss_valid,
            s_iss_ready,
            drive.tag,
            s_cmt_valid,
            s_cmt_tag,
            s_kill_valid,
            s_kill_tag,
            s_kill_fault,
            dut.oldest_reg,
            prog.size()
        );
      // Commit
      if (s_cmt_valid) begin
        i = first_uncommitted();
        if (i < 0 || prog[i].tag != s_cmt_tag) begin
          fail($sformatf("testbench commit of tag %0d out of order", s_cmt_tag));
        end else begin
          prog[i].committed = 1'b1;
          commits++;
          if (prog[i].lsu && prog[i].store && !prog[i].done) early_commits++;
        end
        retire();
      end

      // Kill: the issuer continues with tag T
      if (s_kill_valid) begin
        if (s_kill_fault) faults++;
        else kills++;
        kill_at = find_tag(s_kill_tag);
        while (kill_at >= 0 && prog.size() > kill_at) void'(prog.pop_back());
        next_tag = s_kill_tag;
        if (load_pipe.busy && killed[load_pipe.tag]) load_pipe = '{default: 0};
        if (store_pipe.busy && killed[store_pipe.tag]) store_pipe = '{default: 0};
        own_next = 1'b0;
      end

      step_pipes();
    end
    cycle++;
  end

  task automatic add_issue();
    record_t r;
    int evl;
    if (drive.tag != TAG_W'(next_tag))
      fail($sformatf("testbench issued tag %0d, expected %0d", drive.tag, next_tag));
    r = '{default: 0};
    r.id = next_id++;
    r.tag = drive.tag;
    r.lsu = 1'b1;
    r.store = drive.store;
    r.issue = drive;
    r.want = reference(drive);
    r.issued_at = cycle;
    r.walked_at = -1;
    evl = int'(r.want.desc[EVL_LSB+:VL_W]);
    r.legal = (r.want.cause == 0) && (int'(drive.vstart) < evl);
    if (r.legal) reference_range(r.issue, r.want, r.known, r.lo, r.hi);
    if (!r.legal) begin
      own_next = 1'b1;
      own_tag = r.tag;
      own_status = (r.want.cause != 0) ? ERROR : COMPLETE;
      own_cause = r.want.cause;
    end
    prog.push_back(r);
    next_tag = (next_tag + 1) % 8;
  endtask

  // A load goes only when every older store that may not have queued all
  // its accesses has a known range apart from the load's. The queue decides
  // a cycle before the handshake, from a walk seen a cycle earlier still.
  task automatic check_load_dispatch();
    int j = -1;
    foreach (prog[i]) begin
      if (j < 0 && prog[i].lsu && !prog[i].store && prog[i].legal && !prog[i].dispatched) j = i;
    end
    load_dispatches++;
    if (j < 0) begin
      fail($sformatf("load dispatch of tag %0d with none expected", m_load_desc[TAG_LSB+:TAG_W]));
      return;
    end
    if (m_load_desc !== prog[j].want.desc)
      fail($sformatf(
           "load dispatch %h, expected tag %0d %h", m_load_desc, prog[j].tag, prog[j].want.desc));
    for (int i = 0; i < j; i++) begin
      record_t s = prog[i];
      bit released = (s.walked_at >= 0 && s.walked_at <= cycle - 2)
          || (s.done && s.done_at <= cycle - 1);
      if (s.lsu && s.store && s.legal && !released) begin
        if (!(s.known && prog[j].known && !meets(s, prog[j])))
          fail($sformatf(
               "load tag %0d dispatched past store tag %0d of range %0d %h..%h",
               prog[j].tag,
               s.tag,
               s.known,
               s.lo,
               s.hi
               ));
        else load_passed_store++;
      end
    end
    prog[j].dispatched = 1'b1;
    load_pipe = '{default: 0};
    load_pipe.busy = 1'b1;
    load_pipe.id = prog[j].id;
    load_pipe.tag = prog[j].tag;
    load_pipe.wait_cycles = $urandom_range(0, pipe_wait_max);
  endtask

  task automatic check_store_dispatch();
    int j = -1;
    foreach (prog[i]) begin
      if (j < 0 && prog[i].lsu && prog[i].store && prog[i].legal && !prog[i].dispatched) j = i;
    end
    store_dispatches++;
    if (j < 0) begin
      fail($sformatf("store dispatch of tag %0d with none expected", m_store_desc[TAG_LSB+:TAG_W]));
      return;
    end
    if (m_store_desc !== prog[j].want.desc)
      fail($sformatf(
           "store dispatch %h, expected tag %0d %h", m_store_desc, prog[j].tag, prog[j].want.desc));
    if (m_store_known !== prog[j].known || (prog[j].known && (m_store_lo !== prog[j].lo
        || m_store_hi !== prog[j].hi)))
      fail($sformatf(
           "store tag %0d range %0d %h..%h, expected %0d %h..%h",
           prog[j].tag,
           m_store_known,
           m_store_lo,
           m_store_hi,
           prog[j].known,
           prog[j].lo,
           prog[j].hi
           ));
    if (!prog[j].known && prog[j].want.desc[CLASS_LSB+:3] != INDEXED) unknown_stores++;
    prog[j].dispatched = 1'b1;
    store_pipe = '{default: 0};
    store_pipe.busy = 1'b1;
    store_pipe.id = prog[j].id;
    store_pipe.tag = prog[j].tag;
    store_pipe.wait_cycles = $urandom_range(0, 3 * pipe_wait_max);
  endtask

  // Each pipe model holds one instruction, waits, and offers its report,
  // a store after its walk. Faults land on a random element of the body.
  function automatic void choose_report(ref pipe_t pipe, input bit store);
    int i = find_tag(pipe.tag);
    int first = int'(prog[i].issue.vstart);
    int last = int'(prog[i].want.desc[EVL_LSB+:VL_W]) - 1;
    pipe.offer  = 1'b1;
    pipe.status = COMPLETE;
    pipe.index  = 0;
    pipe.cause  = 0;
    if ($urandom_range(0, 99) < (store ? 15 : 25)) begin
      pipe.index  = $urandom_range(first, last);
      pipe.status = (!store && prog[i].want.desc[FOF_LSB] && pipe.index > 0) ? TRIM : FAULT;
      pipe.cause  = store ? ($urandom_range(0, 1) ? 15 : 7) : ($urandom_range(0, 1) ? 13 : 5);
    end
  endfunction

  function automatic void step_pipes();
    if (load_pipe.busy && !load_pipe.offer) begin
      if (load_pipe.wait_cycles > 0) load_pipe.wait_cycles--;
      else choose_report(load_pipe, 1'b0);
    end
    if (store_pipe.busy && !store_pipe.offer) begin
      if (store_pipe.wait_cycles > 0) store_pipe.wait_cycles--;
      else if (store_pipe.walked) choose_report(store_pipe, 1'b1);
    end
  endfunction

  // DRIVER
  // Decides every input at the falling edge from the state the monitor
  // left: a kill or fault first, then a commit, then an issue.
  task automatic drive_inputs(bit issuing);
    int u = first_uncommitted();
    int kill_index = -1;

    s_kill_valid = 1'b0;
    s_kill_fault = 1'b0;
    s_cmt_valid  = 1'b0;
    s_walk_valid = 1'b0;

    // A committed store that faulted takes every younger instruction with it
    if (kill_younger) begin
      if (u >= 0) begin
        kill_index = u;
        store_fault_kills++;
      end
      kill_younger = 1'b0;
    end else if (u >= 0 && prog[u].lsu && prog[u].done && prog[u].status inside {FAULT, TRIM}) begin
      if ($urandom_range(0, 1)) begin
        kill_index   = u;
        s_kill_fault = 1'b1;
      end
    end else if (u >= 0 && $urandom_range(0, 999) < kill_permille) begin
      kill_index = $urandom_range(u, prog.size() - 1);
    end
    if (kill_index >= 0) begin
      s_kill_valid = 1'b1;
      s_kill_tag   = TAG_W'(prog[kill_index].tag);
    end

    // Commit the oldest, a load after its report, a store also before it,
    // and nothing while a committed store is pending
    if (u >= 0 && kill_index != u && !store_pending() && !kill_younger
        && prog[u].issued_at < cycle && $urandom_range(
            0, 99
        ) < commit_rate) begin
      if (!prog[u].lsu || (prog[u].done && prog[u].status inside {COMPLETE, ERROR})
          || (prog[u].store && !prog[u].done && $urandom_range(
              0, 99
          ) < early_rate)) begin
        s_cmt_valid = 1'b1;
        s_cmt_tag   = TAG_W'(prog[u].tag);
      end
    end

    // Issue: an offer holds until taken, and is dropped after a kill
    if (s_iss_valid && (issue_taken || offer_stale)) begin
      s_iss_valid = 1'b0;
      offer_stale = 1'b0;
    end
    if (s_iss_valid) begin
      if (s_kill_valid) offer_stale = 1'b1;
    end else if ((issuing || first_after_reset) && find_tag(
            next_tag
        ) < 0 && (first_after_reset || $urandom_range(
            0, 99
        ) < issue_rate)) begin
      if (s_kill_valid) begin
        // Offered against a kill, which the queue must not take
        drive = iq_issue(next_tag);
        s_iss_valid = 1'b1;
        offer_stale = 1'b1;
      end else if (!first_after_reset && $urandom_range(0, 99) < 20) begin
        record_t r = '{default: 0};
        r.id = next_id++;
        r.tag = next_tag;
        r.issued_at = cycle;
        r.walked_at = -1;
        prog.push_back(r);
        next_tag = (next_tag + 1) % 8;
      end else begin
        drive = iq_issue(next_tag);
        s_iss_valid = 1'b1;
      end
    end
    issue_taken = 1'b0;

    // Pipes
    m_load_ready = !load_pipe.busy && $urandom_range(0, 99) < ready_rate;
    s_load_done_valid = load_pipe.busy && load_pipe.offer;
    s_load_done_tag = TAG_W'(load_pipe.tag);
    s_load_done_status = 2'(load_pipe.status);
    s_load_done_index = VL_W'(load_pipe.index);
    s_load_done_cause = CAUSE_W'(load_pipe.cause);
    m_store_ready = !store_pipe.busy && $urandom_range(0, 99) < ready_rate;
    s_walk_valid = store_pipe.busy && !store_pipe.walked && store_pipe.wait_cycles == 0;
    s_walk_tag = TAG_W'(store_pipe.tag);
    s_store_done_valid = store_pipe.busy && store_pipe.offer;
    s_store_done_tag = TAG_W'(store_pipe.tag);
    s_store_done_status = 2'(store_pipe.status);
    s_store_done_index = VL_W'(store_pipe.index);
    s_store_done_cause = CAUSE_W'(store_pipe.cause);
  endtask

  task automatic quiet_inputs();
    s_iss_valid = 1'b0;
    s_cmt_valid = 1'b0;
    s_kill_valid = 1'b0;
    s_walk_valid = 1'b0;
    s_load_done_valid = 1'b0;
    s_store_done_valid = 1'b0;
    m_load_ready = 1'b0;
    m_store_ready = 1'b0;
    offer_stale = 1'b0;
  endtask

  // SEQUENCE
  initial begin
    int idle = 0;
    int last_commits = 0;

    drive = iq_issue(0);
    quiet_inputs();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      @(negedge clk);
      if (n == RANDOM_CYCLES / 2) begin
        // Reset in mid-traffic, then an issue in the first cycle after it
        quiet_inputs();
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        first_after_reset = 1'b1;
      end
      if (n % 4000 == 0) begin
        ready_rate = (ready_rate >= 90) ? 20 : ready_rate + 35;
        issue_rate = $urandom_range(30, 100);
        commit_rate = $urandom_range(20, 90);
        early_rate = $urandom_range(0, 100);
        pipe_wait_max = $urandom_range(0, 30);
        kill_permille = $urandom_range(0, 40);
      end
      drive_inputs(1'b1);
      if (commits != last_commits || prog.size() == 0) idle = 0;
      else if (++idle > 3000) begin
        fail($sformatf("no commit for %0d cycles with %0d instructions in flight", idle, prog.size()
             ));
        break;
      end
      last_commits = commits;
    end

    // Drain: commit and report everything left
    ready_rate = 100;
    kill_permille = 0;
    commit_rate = 100;
    for (int n = 0; n < 3000 && (prog.size() != 0 || s_iss_valid); n++) begin
      @(negedge clk);
      drive_inputs(1'b0);
    end
    @(negedge clk);
    quiet_inputs();
    repeat (3) @(negedge clk);
    if (prog.size() != 0) fail($sformatf("%0d instructions never finished", prog.size()));
    if (m_busy || m_store_pending) fail("busy or store pending after the drain");

    $display("reports: complete %0d (empty %0d), fault %0d, trim %0d, error %0d",
             reports[COMPLETE], empty_reports, reports[FAULT], reports[TRIM], reports[ERROR]);
    $display(
        "dispatches: load %0d, store %0d, both in one cycle %0d; loads past an unwalked store %0d; unknown store ranges %0d",
        load_dispatches, store_dispatches, both_dispatches, load_passed_store, unknown_stores);
    $display(
        "commits %0d (early %0d), pending cycles %0d, kills %0d, faults %0d, kills after a committed store fault %0d",
        commits, early_commits, pending_cycles, kills, faults, store_fault_kills);
    $display(
        "reports that waited %0d, issues met by a kill %0d, issues in the first cycle after reset %0d",
        lost_arbitration, issue_kill_meets, reset_issues);
    if (reports[COMPLETE] == 0 || reports[FAULT] == 0 || reports[TRIM] == 0 || reports[ERROR] == 0
        || empty_reports == 0 || early_commits == 0 || kills == 0 || faults == 0
        || store_fault_kills == 0 || load_passed_store == 0 || both_dispatches == 0 || unknown_stores == 0
        || lost_arbitration == 0 || issue_kill_meets == 0 || reset_issues != 1)
      fail("a case the test needs never happened");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
