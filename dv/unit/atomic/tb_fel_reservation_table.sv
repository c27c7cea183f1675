// Unit testbench of the reservation table against a model of the reservation rules
module tb_fel_reservation_table;
  import fel_pkg::*;

  localparam int unsigned CLOCK_HALF = 5;
  localparam int unsigned RANDOM_PHASE = 30000;
  localparam int unsigned RANDOM_CYCLES = 4 * RANDOM_PHASE;
  localparam int unsigned CYCLE_LIMIT = 500000;
  localparam int unsigned RANDOM_L1S = 44;
  localparam int unsigned RANDOM_LINES = 12;

  logic             clk;
  logic             rst_n;
  l1_id_t           lookup_src;
  line_t            lookup_line;
  logic             lookup_live;
  logic             set_valid;
  l1_id_t           set_src;
  line_t            set_line;
  logic             set_granted;
  logic             clear_own_valid;
  l1_id_t           clear_own_src;
  logic             clear_line_valid;
  line_t            clear_line;
  logic             late_clear_valid;
  line_t            late_clear_line;
  logic [RSV_N-1:0] occupancy;

  fel_reservation_table u_table (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_lookup_src      (lookup_src),
      .i_lookup_line     (lookup_line),
      .o_lookup_live     (lookup_live),
      .i_set_valid       (set_valid),
      .i_set_src         (set_src),
      .i_set_line        (set_line),
      .o_set_granted     (set_granted),
      .i_clear_own_valid (clear_own_valid),
      .i_clear_own_src   (clear_own_src),
      .i_clear_line_valid(clear_line_valid),
      .i_clear_line      (clear_line),
      .i_late_clear_valid(late_clear_valid),
      .i_late_clear_line (late_clear_line),
      .o_valid           (occupancy)
  );

  // Model: one reservation per L1, with its line and the cycle its LL was accepted
  line_t       m_line      [int];
  longint      m_set_cycle [int];
  longint      cycle;
  int unsigned errors;
  int unsigned checks;

  // Cover tallies
  int unsigned grants_free;
  int unsigned grants_own;
  int unsigned grants_expired;
  int unsigned refusals;
  int unsigned same_cycle_set_clear;
  int unsigned live_hits;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  // Cycle watchdog
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $display("TEST FAILED reservation_table (cycle limit %0d reached)", CYCLE_LIMIT);
    $error("cycle limit");
    $finish;
  end

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("CHECK FAILED at cycle %0d: %s", cycle, what);
    if (errors > 30) begin
      $display("TEST FAILED reservation_table (stopped after %0d errors)", errors);
      $error("reservation table mismatches");
      $finish;
    end
  endfunction

  function automatic bit expired(int src);
    return cycle - m_set_cycle[src] > longint'(RSV_TIMEOUT);
  endfunction

  // Oldest entry older than the timeout, or -1
  function automatic int oldest_expired();
    int     victim = -1;
    longint oldest = 0;
    foreach (m_line[src]) begin
      if (expired(src) && (victim < 0 || m_set_cycle[src] < oldest)) begin
        victim = src;
        oldest = m_set_cycle[src];
      end
    end
    return victim;
  endfunction

  function automatic bit model_live(l1_id_t src, line_t line);
    return m_line.exists(int'(src)) && m_line[int'(src)] == line;
  endfunction

  function automatic void idle_inputs();
    set_valid = 1'b0;
    clear_own_valid = 1'b0;
    clear_line_valid = 1'b0;
    late_clear_valid = 1'b0;
    set_src = '0;
    set_line = '0;
    clear_own_src = '0;
    clear_line = '0;
    late_clear_line = '0;
  endfunction

  // One cycle: inputs are driven after an edge, outputs checked at the falling edge, then the
  // model takes the next rising edge
  task automatic step();
    bit grant_expected;
    bit own_entry;
    int victim;
    int count;

    @(negedge clk);
    checks++;
    if (lookup_live !== model_live(lookup_src, lookup_line))
      fail($sformatf(
           "lookup of L1 %0d line %h: live %b, model %b",
           lookup_src,
           lookup_line,
           lookup_live,
           model_live(lookup_src, lookup_line)
           ));
    if (lookup_live === 1'b1) live_hits++;
    count = 0;
    foreach (occupancy[k]) if (occupancy[k] === 1'b1) count++;
    if (count != m_line.size())
      fail($sformatf("%0d entries occupied, model holds %0d", count, m_line.size()));

    // The grant follows the state before this cycle's clears
    own_entry = m_line.exists(int'(set_src));
    victim = oldest_expired();
    grant_expected = own_entry || m_line.size() < RSV_N || victim >= 0;
    if (set_valid && set_granted !== grant_expected)
      fail($sformatf(
           "LL of L1 %0d: granted %b, expected %b (own %0d, %0d held, expired victim %0d)",
           set_src,
           set_granted,
           grant_expected,
           own_entry,
           m_line.size(),
           victim
           ));

    @(posedge clk);

    // Clears act first, then the set
    if (clear_line_valid) foreach (m_line[src]) if (m_line[src] == clear_line) m_line.delete(src);
    if (late_clear_valid)
      foreach (m_line[src]) if (m_line[src] == late_clear_line) m_line.delete(src);
    if (clear_own_valid) m_line.delete(int'(clear_own_src));
    if (set_valid && grant_expected) begin
      if (clear_line_valid || late_clear_valid || clear_own_valid) same_cycle_set_clear++;
      if (own_entry) grants_own++;
      else if (m_line.size() < RSV_N) grants_free++;
      else begin
        grants_expired++;
        m_line.delete(victim);
        m_set_cycle.delete(victim);
      end
      // An LL to the line its entry already holds keeps the entry's age
      if (!m_line.exists(int'(set_src)) || m_line[int'(set_src)] != set_line)
        m_set_cycle[int'(set_src)] = cycle;
      m_line[int'(set_src)] = set_line;
    end else if (set_valid) begin
      refusals++;
    end
    foreach (m_set_cycle[src]) if (!m_line.exists(src)) m_set_cycle.delete(src);
    cycle++;
    #1;
    idle_inputs();
  endtask

  task automatic ll(int src, line_t line);
    set_valid = 1'b1;
    set_src = l1_id_t'(src);
    set_line = line;
    step();
  endtask

  task automatic look(int src, line_t line);
    lookup_src  = l1_id_t'(src);
    lookup_line = line;
    step();
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    m_line.delete();
    m_set_cycle.delete();
    cycle = 0;
  endtask

  function automatic line_t test_line(int n);
    return line_t'(34'h2_A5C3_0000 + 34'(n) * 34'h41);
  endfunction

  // Set, move, lookups of other L1s and lines, clear own
  task automatic directed_basic();
    ll(3, test_line(1));
    look(3, test_line(1));
    look(4, test_line(1));
    look(3, test_line(2));
    ll(3, test_line(2));
    look(3, test_line(1));
    look(3, test_line(2));
    ll(4, test_line(2));
    ll(5, test_line(2));
    clear_own_valid = 1'b1;
    clear_own_src = 4;
    look(4, test_line(2));
    look(5, test_line(2));
    look(3, test_line(2));

    // A failed SC of an L1 with no entry changes nothing
    clear_own_valid = 1'b1;
    clear_own_src = 9;
    look(5, test_line(2));
  endtask

  // Clear by line from the decision port and from the data path
  task automatic directed_clears();
    for (int i = 0; i < 6; i++) ll(10 + i, test_line(i % 3));
    clear_line_valid = 1'b1;
    clear_line = test_line(0);
    look(10, test_line(0));
    look(13, test_line(0));
    look(11, test_line(1));
    late_clear_valid = 1'b1;
    late_clear_line = test_line(1);
    look(14, test_line(1));
    look(12, test_line(2));

    // Both clear ports together on different lines, and on the same line
    for (int i = 0; i < 4; i++) ll(20 + i, test_line(i));
    clear_line_valid = 1'b1;
    clear_line = test_line(0);
    late_clear_valid = 1'b1;
    late_clear_line = test_line(3);
    look(21, test_line(1));
    clear_line_valid = 1'b1;
    clear_line = test_line(1);
    late_clear_valid = 1'b1;
    late_clear_line = test_line(1);
    look(22, test_line(2));
  endtask

  // A set in the cycle its own line is cleared keeps the new entry
  task automatic directed_same_cycle();
    ll(30, test_line(5));
    ll(31, test_line(5));
    clear_line_valid = 1'b1;
    clear_line = test_line(5);
    ll(32, test_line(5));
    look(32, test_line(5));
    look(30, test_line(5));
    late_clear_valid = 1'b1;
    late_clear_line = test_line(5);
    ll(30, test_line(5));
    look(30, test_line(5));
    look(32, test_line(5));

    // Own clear and a set by the same L1 in one cycle
    clear_own_valid = 1'b1;
    clear_own_src = 30;
    ll(30, test_line(6));
    look(30, test_line(6));

    // Clear of the old line while the L1 moves its entry to another line
    clear_line_valid = 1'b1;
    clear_line = test_line(6);
    ll(30, test_line(7));
    look(30, test_line(7));
  endtask

  // Full table: no grant before the timeout, exactly at its end the oldest is replaced
  task automatic directed_full();
    longint target;
    idle_inputs();
    do_reset();
    for (int i = 0; i < RSV_N; i++) begin
      ll(100 + i, test_line(i));
      idle(2);
    end
    ll(200, test_line(40));
    look(200, test_line(40));

    // Refresh the first holder so the second becomes the oldest
    ll(100, test_line(0));
    idle(int'(RSV_TIMEOUT) - 200);

    // Walk up to the boundary of the second holder's entry one LL a cycle
    target = m_set_cycle[101];
    while (cycle - target <= longint'(RSV_TIMEOUT) + 1) ll(201, test_line(41));
    look(101, test_line(1));
    look(201, test_line(41));
    look(102, test_line(2));

    // The refreshed first holder survives until it is itself the oldest expired
    ll(202, test_line(42));
    look(102, test_line(2));
    look(100, test_line(0));
    look(202, test_line(42));

    // Long after the timeout the oldest still goes first
    idle(2 * RSV_TIMEOUT);
    for (int i = 0; i < 6; i++) ll(210 + i, test_line(50 + i));
    look(100, test_line(0));
    look(103, test_line(3));
    look(215, test_line(55));
  endtask

  // Holders that keep re-arming their own lines cannot shut a newcomer out past the timeout
  task automatic directed_rearm();
    longint first_set;
    do_reset();
    for (int i = 0; i < RSV_N; i++) ll(300 + i, test_line(60 + i));
    first_set = 0;
    while (cycle - first_set <= longint'(RSV_TIMEOUT) + 1) begin
      int holder = int'(cycle % RSV_N);
      if (cycle % 2 == 0) ll(300 + holder, test_line(60 + holder));
      else ll(400, test_line(99));
    end
    look(400, test_line(99));
    look(300, test_line(60));
    if (!model_live(400, test_line(99))) fail("newcomer got no entry after the timeout");
  endtask

  // Random sets, moves and clears over more L1s than entries. Busy phases fill the table and
  // draw refusals, and quiet phases let entries age past the timeout.
  task automatic random_sequence();
    do_reset();
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      bit          busy = (n / RANDOM_PHASE) % 2 == 0;
      int unsigned set_permille = busy ? 50 : 1;
      int unsigned clear_permille = busy ? 2 : 1;
      bit          full_risk;
      lookup_src  = l1_id_t'($urandom_range(RANDOM_L1S - 1));
      lookup_line = test_line($urandom_range(RANDOM_LINES - 1));
      if ($urandom_range(999) < set_permille) begin
        set_valid = 1'b1;
        set_src   = l1_id_t'($urandom_range(RANDOM_L1S - 1));
        set_line  = test_line($urandom_range(RANDOM_LINES - 1));
      end

      // A clear that frees an entry in the cycle a full table refuses or replaces is left out,
      // because the specification does not say whether that set may take the freed entry
      full_risk = set_valid && m_line.size() >= RSV_N && !m_line.exists(int'(set_src));
      if (!full_risk && (busy || $urandom_range(99) == 0)) begin
        if ($urandom_range(999) < clear_permille) begin
          clear_line_valid = 1'b1;
          clear_line = test_line($urandom_range(RANDOM_LINES - 1));
        end
        if ($urandom_range(999) < clear_permille) begin
          late_clear_valid = 1'b1;
          late_clear_line = test_line($urandom_range(RANDOM_LINES - 1));
        end
        if ($urandom_range(999) < 2 * clear_permille) begin
          clear_own_valid = 1'b1;
          clear_own_src   = l1_id_t'($urandom_range(RANDOM_L1S - 1));
        end
      end
      step();
    end
  endtask

  initial begin
    int unsigned seed;
    errors = 0;
    checks = 0;
    lookup_src = '0;
    lookup_line = '0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_inputs();
    do_reset();
    if (occupancy !== '0) fail($sformatf("occupancy %h after reset", occupancy));

    directed_basic();
    directed_clears();
    directed_same_cycle();
    directed_full();
    directed_rearm();
    random_sequence();

    if (grants_expired < 10 || refusals < 10 || grants_own < 10 || same_cycle_set_clear < 5)
      fail($sformatf(
           "cases not reached: %0d expired replacements, %0d refusals, %0d moves, %0d sets with a clear",
           grants_expired,
           refusals,
           grants_own,
           same_cycle_set_clear
           ));
    $display(
        "reservation table: %0d cycles, %0d free grants, %0d own, %0d expired replacements, %0d refusals, %0d live lookups",
        cycle, grants_free, grants_own, grants_expired, refusals, live_hits);
    if (errors == 0) $display("TEST PASSED reservation_table (%0d checks)", checks);
    else begin
      $display("TEST FAILED reservation_table (%0d errors in %0d checks)", errors, checks);
      $error("reservation table mismatches");
    end
    $finish;
  end
endmodule
