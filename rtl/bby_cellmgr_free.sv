// Free cell bookkeeping of the cell manager. Cells come first from a first-use
// counter and after that from two free lists kept in the link RAM, so a second
// pop can start while the first waits for its link. A returned chain is spliced
// onto the tail of the shorter list with one link write, and every cell taken
// goes into the prefetch queue of the port with fewer cells waiting. A port
// whose own queue is empty is served from the other port's queue.
`include "bby_assert.svh"

module bby_cellmgr_free
  import bby_pkg::*;
#(
    parameter int unsigned RETURN_PORTS   = 6,
    parameter int unsigned URGENT_SOURCES = 2,
    parameter int unsigned PREFETCH_DEPTH = 4,
    parameter int unsigned LINK_LATENCY   = 3,
    parameter int unsigned LINK_LEVEL_W   = 3
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Allocation
    output logic   [   NUM_PORTS-1:0]                   alloc_valid_o,
    output cell_t  [   NUM_PORTS-1:0]                   alloc_cell_o,
    input  logic   [   NUM_PORTS-1:0]                   alloc_ready_i,
    // Chain returns
    input  logic   [RETURN_PORTS-1:0]                   ret_valid_i,
    input  chain_t [RETURN_PORTS-1:0]                   ret_chain_i,
    output logic   [RETURN_PORTS-1:0]                   ret_ready_o,
    // Link writes of cell writes, waiting and done
    input  logic   [   NUM_PORTS-1:0][LINK_LEVEL_W-1:0] link_owed_i,
    input  logic   [   NUM_PORTS-1:0]                   link_done_i,
    // Link port
    output logic                                        pop_request_o,
    output cell_t                                       pop_cell_o,
    input  logic                                        pop_grant_i,
    output logic                                        splice_request_o,
    output cell_t                                       splice_tail_o,
    output cell_t                                       splice_head_o,
    input  logic                                        splice_grant_i,
    input  cell_t                                       link_rdata_i,
    output logic                                        refill_urgent_o,
    // Occupancy
    output logic   [CELL_COUNT_W-1:0]                   free_count_o,
    output logic   [CELL_COUNT_W-1:0]                   high_water_o,
    input  logic                                        high_water_clear_i
);

  localparam int unsigned LISTS = 2;
  localparam int unsigned LEVEL_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned URGENT_LEVEL = PREFETCH_DEPTH / 2;

  typedef logic [CELL_COUNT_W-1:0] cell_count_t;

  // Return arbiter
  // The first sources are the parsers, whose dropped chains cannot wait for
  // long, so while one of them waits the others are held back. The arbiter
  // sees only offers that were already waiting in the last cycle, which keeps
  // the sources' queue logic off the grants and the hold registers. Such an
  // offer is still there because a source holds it until it is taken.
  logic hold_valid_q;
  chain_t hold_chain_q;
  logic [NUM_PORTS-1:0][LINK_LEVEL_W-1:0] hold_owed_q;
  logic [RETURN_PORTS-1:0] return_waiting_q;
  logic [RETURN_PORTS-1:0] return_request;
  logic [RETURN_PORTS-1:0] return_grant;
  logic return_accept;
  chain_t returned_chain;

  always_comb begin
    return_request = return_waiting_q & {RETURN_PORTS{!hold_valid_q}};
    if (|return_waiting_q[URGENT_SOURCES-1:0]) begin
      return_request[RETURN_PORTS-1:URGENT_SOURCES] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_waiting_q <= '0;
    end else begin
      return_waiting_q <= ret_valid_i & ~return_grant;
    end
  end

  bby_arbiter #(
      .REQUESTERS(RETURN_PORTS)
  ) u_return_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (return_request),
      .advance_i    (1'b1),
      .grant_o      (return_grant),
      .grant_valid_o(),
      .grant_index_o()
  );

  assign ret_ready_o   = return_grant;
  assign return_accept = |return_grant;

  always_comb begin
    returned_chain = '0;
    for (int unsigned source = 0; source < RETURN_PORTS; source++) begin
      if (return_grant[source]) begin
        returned_chain = ret_chain_i[source];
      end
    end
  end

  // Prefetch queues
  // Each queue is a shift register with its head in slot 0. A port whose own
  // queue is empty takes from the other queue instead, to avoid dropping a
  // frame while the idle port sits on the last free cells. It takes the second
  // cell while that queue holds two or more, so both ports can take in one
  // cycle, and the last cell only in a cycle in which its owner takes none.
  // Only that last case makes a valid wait on the other port's ready.
  cell_t [NUM_PORTS-1:0][PREFETCH_DEPTH-1:0] prefetch_cell_q, prefetch_cell_d;
  logic [NUM_PORTS-1:0][LEVEL_W-1:0] prefetch_level_q, prefetch_level_d;
  logic [NUM_PORTS-1:0] prefetch_push;
  logic [NUM_PORTS-1:0] prefetch_empty;
  logic [NUM_PORTS-1:0] prefetch_full;
  logic [NUM_PORTS-1:0] borrow_second;
  logic [NUM_PORTS-1:0] borrow_last;
  logic [NUM_PORTS-1:0] head_taken;
  logic [NUM_PORTS-1:0] second_taken;
  logic [NUM_PORTS-1:0] alloc_take;
  cell_t refill_cell;

  // Offers
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      prefetch_empty[port] = prefetch_level_q[port] == '0;
      prefetch_full[port]  = prefetch_level_q[port] == LEVEL_W'(PREFETCH_DEPTH);
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      borrow_second[port] = prefetch_empty[port] && prefetch_level_q[1-port] >= LEVEL_W'(2);
      borrow_last[port] = prefetch_empty[port] && prefetch_level_q[1-port] == LEVEL_W'(1);
      alloc_valid_o[port] = !prefetch_empty[port] || borrow_second[port] ||
          (borrow_last[port] && !alloc_ready_i[1-port]);
      if (!prefetch_empty[port]) begin
        alloc_cell_o[port] = prefetch_cell_q[port][0];
      end else if (borrow_second[port]) begin
        alloc_cell_o[port] = prefetch_cell_q[1-port][1];
      end else begin
        alloc_cell_o[port] = prefetch_cell_q[1-port][0];
      end
    end
  end

  assign alloc_take = alloc_valid_o & alloc_ready_i;

  // Cells leaving each queue
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      head_taken[port] = (alloc_take[port] && !prefetch_empty[port]) ||
          (alloc_take[1-port] && borrow_last[1-port]);
      second_taken[port] = alloc_take[1-port] && borrow_second[1-port];
    end
  end

  // Queue after each way of taking, refill appended
  //
  // A port's ready arrives late from the parser, so each queue is worked out
  // for no take, the head, the second cell and both, and the takes only pick
  // one of the four. Index 0 is no take, 1 the head, 2 the second cell and 3
  // both.
  localparam int unsigned TAKE_KINDS = 4;

  cell_t [NUM_PORTS-1:0][TAKE_KINDS-1:0][PREFETCH_DEPTH-1:0] after_cell;
  logic [NUM_PORTS-1:0][TAKE_KINDS-1:0][LEVEL_W-1:0] after_level;
  logic [NUM_PORTS-1:0][1:0] take_kind;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned kind = 0; kind < TAKE_KINDS; kind++) begin
        after_cell[port][kind]  = prefetch_cell_q[port];
        after_level[port][kind] = prefetch_level_q[port] - LEVEL_W'(kind[0]) - LEVEL_W'(kind[1]);
        for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
          if (kind == 3) begin
            if (slot + 2 < PREFETCH_DEPTH) begin
              after_cell[port][kind][slot] = prefetch_cell_q[port][slot+2];
            end
          end else if (kind == 1 || (kind == 2 && slot > 0)) begin
            if (slot + 1 < PREFETCH_DEPTH) begin
              after_cell[port][kind][slot] = prefetch_cell_q[port][slot+1];
            end
          end
        end

        if (prefetch_push[port]) begin
          for (int unsigned slot = 0; slot < PREFETCH_DEPTH; slot++) begin
            if (after_level[port][kind] == LEVEL_W'(slot)) begin
              after_cell[port][kind][slot] = refill_cell;
            end
          end
          after_level[port][kind] = after_level[port][kind] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      take_kind[port] = {second_taken[port], head_taken[port]};
      prefetch_cell_d[port]  = after_cell[port][take_kind[port]];
      prefetch_level_d[port] = after_level[port][take_kind[port]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefetch_level_q <= '0;
    end else begin
      prefetch_level_q <= prefetch_level_d;
    end
  end

  always_ff @(posedge clk_i) begin
    prefetch_cell_q <= prefetch_cell_d;
  end

  // Refill target
  logic refill_wanted;
  logic refill_port;
  logic refill_fire;

  assign refill_wanted = |(~prefetch_full);
  assign refill_port = !prefetch_full[1] &&
      (prefetch_full[0] || prefetch_level_q[1] < prefetch_level_q[0]);

  // A prefetch queue that runs low lets pops and splices go ahead of joins.
  // The flag is a cycle late, which the queue depth covers.
  logic refill_urgent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_urgent_q <= 1'b0;
    end else begin
      refill_urgent_q <= 1'b0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (prefetch_level_q[port] < LEVEL_W'(URGENT_LEVEL)) begin
          refill_urgent_q <= 1'b1;
        end
      end
    end
  end

  // Free lists
  cell_count_t fresh_q, fresh_d;
  cell_t [LISTS-1:0] head_q, head_d;
  cell_t [LISTS-1:0] tail_q, tail_d;
  cell_count_t [LISTS-1:0] count_q;
  cell_count_t [LISTS-1:0] count_now;
  logic [LISTS-1:0] popped_q;
  logic [LISTS-1:0] spliced_q;
  logic [CHAIN_LEN_W-1:0] spliced_length_q;
  logic [LISTS-1:0] pending_q, pending_d;
  logic [LISTS-1:0] empty_q, empty_d;
  logic [LISTS-1:0] single_q, single_d;
  logic fresh_left;

  // Less-than against the power-of-two count is a single bit, and this flag
  // starts the link port's longest path
  assign fresh_left = fresh_q < cell_count_t'(CELL_COUNT);
  assign refill_urgent_o = refill_urgent_q && !fresh_left;

  // Lengths compared two cycles early, which keeps the comparison off the
  // link port's path. A stale choice only costs balance between the lists.
  logic pop_prefer;
  logic splice_prefer_q;

  assign pop_prefer = count_q[1] > count_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      splice_prefer_q <= 1'b0;
    end else begin
      splice_prefer_q <= count_q[1] < count_q[0];
    end
  end

  // Pop from the longer list that has no pop in flight
  // We make this choice a cycle ahead from the next list flags and register
  // it, so the pop request to the link arbiter starts at flops.
  logic [LISTS-1:0] poppable_q, poppable_d;
  logic pop_list_q, pop_list_d;
  logic pop_single_q, pop_single_d;
  logic pop_list;
  logic pop_single;
  logic pop_wanted;
  logic pop_fire;

  assign pop_list = pop_list_q;
  assign pop_single = pop_single_q;
  assign pop_wanted = refill_wanted && !fresh_left && |poppable_q;
  assign pop_request_o = pop_wanted && !pop_single;
  assign pop_cell_o = head_q[pop_list];
  assign pop_fire = pop_wanted && (pop_single || pop_grant_i);

  // A list down to one cell is popped without reading its link. If a splice
  // lands on that list in the same cycle, it is treated as a splice onto an
  // empty list, so the pop and the splice never touch the same link entry.
  logic hold_ready;
  logic splice_list;
  logic splice_into_empty;
  logic splice_fire;

  assign hold_ready = hold_valid_q && hold_owed_q == '0;
  assign splice_list = splice_prefer_q;
  assign splice_into_empty = empty_q[splice_list] ||
      (pop_wanted && pop_single && pop_list == splice_list);
  assign splice_request_o = hold_ready && !splice_into_empty;
  assign splice_tail_o = tail_q[splice_list];
  assign splice_head_o = hold_chain_q.head;
  assign splice_fire = hold_ready && (splice_into_empty || splice_grant_i);

  // Pops waiting for their link
  logic [LINK_LATENCY-1:0] flight_valid_q;
  logic [LINK_LATENCY-1:0] flight_list_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_valid_q <= '0;
      flight_list_q  <= '0;
    end else begin
      flight_valid_q <= {flight_valid_q[LINK_LATENCY-2:0], pop_fire && !pop_single};
      flight_list_q  <= {flight_list_q[LINK_LATENCY-2:0], pop_list};
    end
  end

  // Refill source
  assign refill_fire = refill_wanted && (fresh_left || pop_fire);
  assign refill_cell = fresh_left ? cell_t'(fresh_q) : head_q[pop_list];

  always_comb begin
    prefetch_push = '0;
    prefetch_push[refill_port] = refill_fire;
  end

  // List lengths
  // The pops and splices of a cycle are added in the next cycle, so the grants
  // never reach an adder. The empty and single flags are kept up to date
  // instead, and they and the pop choice taken from them are all that the
  // pops and splices look at.
  logic [LISTS-1:0] count_double;
  logic chain_single;

  assign chain_single = hold_chain_q.length == CHAIN_LEN_W'(1);

  always_comb begin
    for (int unsigned list = 0; list < LISTS; list++) begin
      count_now[list] = count_q[list] - cell_count_t'(popped_q[list]);
      if (spliced_q[list]) begin
        count_now[list] = count_now[list] + cell_count_t'(spliced_length_q);
      end
      count_double[list] = count_now[list] == cell_count_t'(2);
    end
  end

  // List update
  always_comb begin
    fresh_d = fresh_q;
    head_d = head_q;
    tail_d = tail_q;
    pending_d = pending_q;
    empty_d = empty_q;
    single_d = single_q;

    if (refill_fire && fresh_left) begin
      fresh_d = fresh_q + 1'b1;
    end

    for (int unsigned list = 0; list < LISTS; list++) begin
      if (flight_valid_q[LINK_LATENCY-1] && flight_list_q[LINK_LATENCY-1] == list[0]) begin
        head_d[list] = link_rdata_i;
        pending_d[list] = 1'b0;
      end
      if (pop_fire && pop_list == list[0]) begin
        pending_d[list] = !pop_single;
        empty_d[list]   = single_q[list];
        single_d[list]  = count_double[list];
      end
      if (splice_fire && splice_list == list[0]) begin
        empty_d[list] = 1'b0;
        single_d[list] = chain_single &&
            ((pop_fire && pop_list == list[0]) ? single_q[list] : empty_q[list]);
        tail_d[list] = hold_chain_q.tail;
      end

      // A splice onto an empty list sets the head without a grant, so the
      // grant is kept out of the head's select
      if (hold_ready && splice_into_empty && splice_list == list[0]) begin
        head_d[list] = hold_chain_q.head;
      end
    end
  end

  // Next pop choice
  always_comb begin
    poppable_d   = ~empty_d & ~pending_d;
    pop_list_d   = poppable_d[1] && (!poppable_d[0] || pop_prefer);
    pop_single_d = single_d[pop_list_d];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poppable_q   <= '0;
      pop_list_q   <= 1'b0;
      pop_single_q <= 1'b0;
    end else begin
      poppable_q   <= poppable_d;
      pop_list_q   <= pop_list_d;
      pop_single_q <= pop_single_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q   <= '0;
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
      popped_q  <= '0;
      spliced_q <= '0;
      spliced_length_q <= '0;
      pending_q <= '0;
      empty_q   <= '1;
      single_q  <= '0;
    end else begin
      fresh_q <= fresh_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_now;
      for (int unsigned list = 0; list < LISTS; list++) begin
        popped_q[list]  <= pop_fire && pop_list == list[0];
        spliced_q[list] <= splice_fire && splice_list == list[0];
      end
      spliced_length_q <= hold_chain_q.length;
      empty_q <= empty_d;
      single_q <= single_d;
      pending_q <= pending_d;
    end
  end

  // Returned chain waiting for its splice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_chain_q <= '0;
      hold_owed_q  <= '0;
    end else if (return_accept) begin
      hold_valid_q <= 1'b1;
      hold_chain_q <= returned_chain;
      hold_owed_q  <= link_owed_i;
    end else begin
      if (splice_fire) begin
        hold_valid_q <= 1'b0;
      end
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (link_done_i[port] && hold_owed_q[port] != '0) begin
          hold_owed_q[port] <= hold_owed_q[port] - 1'b1;
        end
      end
    end
  end

  // Cells in use and high-water mark
  // Allocations and returns are counted one cycle after their handshakes,
  // which keeps those handshakes away from the adders. The count of cells in
  // use before this cycle's transfers (held_now) is exact all the same. The
  // mark compares the registered count, so it follows two cycles late.
  cell_count_t held_q;
  cell_count_t held_now;
  cell_count_t high_water_q, high_water_d;
  cell_count_t alloc_count;
  logic [NUM_PORTS-1:0] alloc_taken_q;
  logic returned_q;
  logic [CHAIN_LEN_W-1:0] returned_length_q;

  always_comb begin
    alloc_count = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      alloc_count = alloc_count + cell_count_t'(alloc_taken_q[port]);
    end
    held_now = held_q + alloc_count;
    if (returned_q) begin
      held_now = held_now - cell_count_t'(returned_length_q);
    end
  end

  always_comb begin
    high_water_d = (held_q > high_water_q) ? held_q : high_water_q;
    if (high_water_clear_i) begin
      high_water_d = held_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      alloc_taken_q <= '0;
      returned_q <= 1'b0;
      returned_length_q <= '0;
      high_water_q <= '0;
    end else begin
      held_q <= held_now;
      alloc_taken_q <= alloc_take;
      returned_q <= return_accept;
      returned_length_q <= returned_chain.length;
      high_water_q <= high_water_d;
    end
  end

  assign free_count_o = cell_count_t'(CELL_COUNT) - held_now;
  assign high_water_o = high_water_q;

  // Assertions
  // verilog_format: off
`ifndef SYNTHESIS
  cell_count_t free_inside;
  cell_count_t taken_now;
  cell_t [LINK_LATENCY-1:0] flight_cell_q;
  logic pop_prefer_q;

  // Free cells held inside the unit
  always_comb begin
    free_inside = count_now[0] + count_now[1] + (cell_count_t'(CELL_COUNT) - fresh_q);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      free_inside = free_inside + cell_count_t'(prefetch_level_q[port]);
    end
    if (hold_valid_q) begin
      free_inside = free_inside + cell_count_t'(hold_chain_q.length);
    end
  end

  assign taken_now = cell_count_t'($countones(alloc_take));

  // Cells of the pops in flight
  always_ff @(posedge clk_i) begin
    flight_cell_q <= {flight_cell_q[LINK_LATENCY-2:0], pop_cell_o};
  end

  // Length comparison that the registered pop choice used
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_prefer_q <= 1'b0;
    end else begin
      pop_prefer_q <= pop_prefer;
    end
  end

  // Testbenches read this to see that the case was reached
  int unsigned pop_meets_splice;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_meets_splice <= 0;
    end else if (pop_fire && pop_single && splice_fire && splice_list == pop_list) begin
      pop_meets_splice <= pop_meets_splice + 1;
    end
  end
`endif

  `BBY_ASSERT_INIT(a_link_stages, LINK_LATENCY >= 2,
      "bby_cellmgr_free: the link pipeline has at least two stages")
  `BBY_ASSERT_INIT(a_two_ports, NUM_PORTS == 2,
      "bby_cellmgr_free: the refill choice is written for two ports")
  `BBY_ASSERT_INIT(a_urgent_sources, URGENT_SOURCES > 0 && URGENT_SOURCES < RETURN_PORTS,
      "bby_cellmgr_free: the urgent sources must be a part of the sources")

  `BBY_ASSERT(a_free_plus_held, free_inside == cell_count_t'(CELL_COUNT) - held_now)

  `BBY_ASSERT(a_held_in_range,
      held_now <= cell_count_t'(CELL_COUNT) && fresh_q <= cell_count_t'(CELL_COUNT))

  `BBY_ASSERT(a_high_water_covers_held, 1'b1 |=> high_water_q >= $past(held_q))

  `BBY_ASSERT(a_length_flags,
      empty_q == {count_now[1] == '0, count_now[0] == '0} &&
      single_q == {count_now[1] == cell_count_t'(1), count_now[0] == cell_count_t'(1)})

  `BBY_ASSERT(a_poppable_current, poppable_q == (~empty_q & ~pending_q))

  `BBY_ASSERT(a_pop_list_current, pop_list_q == (poppable_q[1] && (!poppable_q[0] || pop_prefer_q)))

  `BBY_ASSERT(a_pop_single_current, pop_single_q == single_q[pop_list_q])

  `BBY_ASSERT(a_pending_has_cells, (!pending_q[0] || !empty_q[0]) && (!pending_q[1] || !empty_q[1]))

  `BBY_ASSERT(a_pop_reads_no_tail, pop_request_o |-> pop_cell_o != tail_q[pop_list])

`ifndef SYNTHESIS
  for (genvar stage = 0; stage < LINK_LATENCY; stage++) begin : g_no_overlap
    `BBY_ASSERT(a_splice_misses_pop,
        splice_request_o && splice_grant_i && flight_valid_q[stage] &&
        flight_list_q[stage] == splice_list |-> flight_cell_q[stage] != splice_tail_o)
  end
`endif

  `BBY_ASSERT(a_one_link_access, !(pop_grant_i && splice_grant_i))

  `BBY_ASSERT(a_grant_requested,
      (!pop_grant_i || pop_request_o) && (!splice_grant_i || splice_request_o))

  `BBY_ASSERT(a_request_offered, (return_request & ~ret_valid_i) == '0)

  `BBY_ASSERT(a_return_length,
      return_accept |-> returned_chain.length != '0 &&
      cell_count_t'(returned_chain.length) <= held_now + taken_now)

  `BBY_ASSERT(a_return_single_cell,
      return_accept && returned_chain.length == CHAIN_LEN_W'(1) |->
      returned_chain.head == returned_chain.tail)

  // A port is refused only when fewer cells wait in both queues than ports
  // take, and never gets the cell that the other port takes
  `BBY_ASSERT(a_refused_only_when_short,
      |(alloc_ready_i & ~alloc_valid_o) |->
      32'(prefetch_level_q[0]) + 32'(prefetch_level_q[1]) < $countones(alloc_ready_i))

  `BBY_ASSERT(a_distinct_cells, &alloc_take |-> alloc_cell_o[0] != alloc_cell_o[1])

  `BBY_ASSERT(a_push_room,
      (prefetch_push & prefetch_full) == '0 && $countones(prefetch_push) <= 1)

`ifndef SYNTHESIS
  // An offer from the port's own queue stands until it is taken, unless the
  // other port takes that cell as the last one. A borrowed offer can change.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_alloc_handshake
    `BBY_ASSERT(a_alloc_held,
        !prefetch_empty[port] && !alloc_ready_i[port] &&
        !(alloc_take[1-port] && borrow_last[1-port]) |=> alloc_valid_o[port]
        && $stable(alloc_cell_o[port]))

    `BBY_ASSERT(a_head_waiting, head_taken[port] |-> !prefetch_empty[port])

    `BBY_ASSERT(a_second_waiting, second_taken[port] |-> prefetch_level_q[port] >= LEVEL_W'(2))
  end

  for (genvar source = 0; source < RETURN_PORTS; source++) begin : g_return_handshake
    `BBY_ASSERT(a_return_held,
        ret_valid_i[source] && !ret_ready_o[source] |=> ret_valid_i[source]
        && $stable(ret_chain_i[source]))
  end
`endif

  // One-cell list and exhaustion
  `BBY_COVER(c_pop_meets_splice, pop_fire && pop_single && splice_fire && splice_list == pop_list)
  `BBY_COVER(c_urgent_return,
      |return_grant[URGENT_SOURCES-1:0] && |ret_valid_i[RETURN_PORTS-1:URGENT_SOURCES])
  `BBY_COVER(c_alloc_refused, |(alloc_ready_i & ~alloc_valid_o) && free_count_o == '0)

  // Cells taken from the other port's queue
  `BBY_COVER(c_borrow_second, |(alloc_take & borrow_second) && !(&alloc_take))
  `BBY_COVER(c_borrow_beside_owner, |(alloc_take & borrow_second) && &alloc_take)
  `BBY_COVER(c_borrow_last, |(alloc_take & borrow_last))
  `BBY_COVER(c_last_cell_contested, |(alloc_ready_i & borrow_last) && &alloc_ready_i)
  // verilog_format: on

endmodule
