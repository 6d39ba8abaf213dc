// Free-list harness: follows one tracked cell through the free-list unit.
// The tracked cell is any cell in a proof and a chosen one in simulation. The
// harness keeps its own view of where the cell is (first-use range, a prefetch
// queue, the client, the returned chain, a free list) and checks the unit's
// registers against it. Because the cell is arbitrary, a cell that is handed
// out twice or sits on a list twice breaks one of these checks.
module bby_cellmgr_free_formal
  import bby_pkg::*;
#(
    parameter int unsigned RETURN_PORTS = 6,
    parameter int unsigned LINK_LATENCY = 3,
    parameter int unsigned LINK_LEVEL_W = 3
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  cell_t                                       tracked_cell_i,
    // Allocation
    output logic   [   NUM_PORTS-1:0]                   alloc_valid_o,
    output cell_t  [   NUM_PORTS-1:0]                   alloc_cell_o,
    input  logic   [   NUM_PORTS-1:0]                   alloc_ready_i,
    // Chain returns, with the tracked cell's place in the chain if it holds it
    input  logic   [RETURN_PORTS-1:0]                   ret_valid_i,
    input  chain_t [RETURN_PORTS-1:0]                   ret_chain_i,
    input  logic   [RETURN_PORTS-1:0]                   ret_tracked_i,
    input  logic   [RETURN_PORTS-1:0][ CHAIN_LEN_W-1:0] ret_tracked_position_i,
    output logic   [RETURN_PORTS-1:0]                   ret_ready_o,
    // Link writes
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
    // Occupancy
    output logic   [CELL_COUNT_W-1:0]                   free_count_o,
    output logic   [CELL_COUNT_W-1:0]                   high_water_o,
    input  logic                                        high_water_clear_i
);

  typedef logic [CELL_COUNT_W-1:0] cell_count_t;

  typedef enum logic [2:0] {
    PLACE_FRESH  = 3'd0,
    PLACE_QUEUE  = 3'd1,
    PLACE_CLIENT = 3'd2,
    PLACE_HOLD   = 3'd3,
    PLACE_LIST   = 3'd4
  } place_e;

  bby_cellmgr_free #(
      .RETURN_PORTS  (RETURN_PORTS),
      .PREFETCH_DEPTH(4),
      .LINK_LATENCY  (LINK_LATENCY),
      .LINK_LEVEL_W  (LINK_LEVEL_W)
  ) u_free (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_o     (alloc_valid_o),
      .alloc_cell_o      (alloc_cell_o),
      .alloc_ready_i     (alloc_ready_i),
      .ret_valid_i       (ret_valid_i),
      .ret_chain_i       (ret_chain_i),
      .ret_ready_o       (ret_ready_o),
      .link_owed_i       (link_owed_i),
      .link_done_i       (link_done_i),
      .pop_request_o     (pop_request_o),
      .pop_cell_o        (pop_cell_o),
      .pop_grant_i       (pop_grant_i),
      .splice_request_o  (splice_request_o),
      .splice_tail_o     (splice_tail_o),
      .splice_head_o     (splice_head_o),
      .splice_grant_i    (splice_grant_i),
      .link_rdata_i      (link_rdata_i),
      .refill_urgent_o   (),
      .free_count_o      (free_count_o),
      .high_water_o      (high_water_o),
      .high_water_clear_i(high_water_clear_i)
  );

  // Unit state seen by the checks
  cell_count_t fresh;
  cell_t [1:0] head;
  cell_t [1:0] tail;
  cell_count_t [1:0] count;
  logic [1:0] pending;
  logic link_back;
  logic link_back_list;
  logic pop_fire;
  logic pop_list;
  logic pop_single;
  logic splice_fire;
  logic splice_list;
  logic splice_into_empty;
  logic hold_valid;
  chain_t hold_chain;
  logic [RETURN_PORTS-1:0] return_grant;
  logic refill_fire;
  cell_t refill_cell;
  logic refill_port;
  logic [NUM_PORTS-1:0][2:0] prefetch_level;
  cell_t [NUM_PORTS-1:0][3:0] prefetch_cell;
  cell_count_t held;

  assign fresh = u_free.fresh_q;
  assign head = u_free.head_q;
  assign tail = u_free.tail_q;
  assign count = u_free.count_now;
  assign pending = u_free.pending_q;
  assign link_back = u_free.flight_valid_q[LINK_LATENCY-1];
  assign link_back_list = u_free.flight_list_q[LINK_LATENCY-1];
  assign pop_fire = u_free.pop_fire;
  assign pop_list = u_free.pop_list;
  assign pop_single = u_free.pop_single;
  assign splice_fire = u_free.splice_fire;
  assign splice_list = u_free.splice_list;
  assign splice_into_empty = u_free.splice_into_empty;
  assign hold_valid = u_free.hold_valid_q;
  assign hold_chain = u_free.hold_chain_q;
  assign return_grant = u_free.return_grant;
  assign refill_fire = u_free.refill_fire;
  assign refill_cell = u_free.refill_cell;
  assign refill_port = u_free.refill_port;
  assign prefetch_level = u_free.prefetch_level_q;
  assign prefetch_cell = u_free.prefetch_cell_q;
  assign held = u_free.held_now;

  // Queue slot that each port is offered
  // A port with cells of its own takes its own head. Otherwise it takes the
  // second cell of the other queue, or that queue's last cell while the other
  // port does not ask for one.
  logic [NUM_PORTS-1:0] own_waiting;
  logic [NUM_PORTS-1:0] source_queue;
  logic [NUM_PORTS-1:0] source_second;
  logic [NUM_PORTS-1:0] offer_due;
  logic [NUM_PORTS-1:0] alloc_take;
  logic [NUM_PORTS-1:0] head_taken;
  logic [NUM_PORTS-1:0] second_taken;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      own_waiting[port] = prefetch_level[port] != '0;
      source_queue[port] = own_waiting[port] ? port[0] : !port[0];
      source_second[port] = !own_waiting[port] && prefetch_level[1-port] >= 3'd2;
      offer_due[port] = own_waiting[port] || prefetch_level[1-port] >= 3'd2 ||
          (prefetch_level[1-port] == 3'd1 && !alloc_ready_i[1-port]);
    end
    alloc_take   = alloc_valid_o & alloc_ready_i;
    head_taken   = '0;
    second_taken = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (alloc_take[port]) begin
        if (source_second[port]) begin
          second_taken[source_queue[port]] = 1'b1;
        end else begin
          head_taken[source_queue[port]] = 1'b1;
        end
      end
    end
  end

  // Tracked cell, fixed from reset on
  cell_t tracked;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracked <= tracked_cell_i;
    end
  end

  // Cells held by the client
  cell_count_t client_cells_q;
  cell_count_t client_cells_d;
  cell_count_t returned_length;

  always_comb begin
    returned_length = '0;
    for (int unsigned source = 0; source < RETURN_PORTS; source++) begin
      if (return_grant[source]) begin
        returned_length = cell_count_t'(ret_chain_i[source].length);
      end
    end
    client_cells_d = client_cells_q + cell_count_t'(alloc_take[0]) +
        cell_count_t'(alloc_take[1]) - returned_length;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      client_cells_q <= '0;
    end else begin
      client_cells_q <= client_cells_d;
    end
  end

  // Where the tracked cell is
  place_e place_q, place_d;
  logic which_q, which_d;
  cell_count_t position_q, position_d;
  logic returned_tracked;
  cell_count_t returned_position;
  cell_count_t refill_position;

  // A refill lands behind the cells that stay in its queue
  assign refill_position = cell_count_t'(prefetch_level[refill_port]) -
      cell_count_t'(head_taken[refill_port]) - cell_count_t'(second_taken[refill_port]);

  always_comb begin
    returned_tracked  = 1'b0;
    returned_position = '0;
    for (int unsigned source = 0; source < RETURN_PORTS; source++) begin
      if (return_grant[source] && ret_tracked_i[source]) begin
        returned_tracked  = 1'b1;
        returned_position = cell_count_t'(ret_tracked_position_i[source]);
      end
    end
  end

  always_comb begin
    place_d = place_q;
    which_d = which_q;
    position_d = position_q;
    unique case (place_q)
      PLACE_FRESH: begin
        if (refill_fire && fresh == cell_count_t'(tracked)) begin
          place_d = PLACE_QUEUE;
          which_d = refill_port;
          position_d = refill_position;
        end
      end
      PLACE_QUEUE: begin
        if ((head_taken[which_q] && position_q == '0) ||
            (second_taken[which_q] && position_q == cell_count_t'(1))) begin
          place_d = PLACE_CLIENT;
        end else begin
          position_d = position_q - cell_count_t'(head_taken[which_q]) -
              cell_count_t'(second_taken[which_q] && position_q >= cell_count_t'(2));
        end
      end
      PLACE_CLIENT: begin
        if (returned_tracked) begin
          place_d = PLACE_HOLD;
          position_d = returned_position;
        end
      end
      PLACE_HOLD: begin
        if (splice_fire) begin
          place_d = PLACE_LIST;
          which_d = splice_list;
          position_d = count[splice_list] -
              cell_count_t'(pop_fire && pop_list == splice_list) + position_q;
        end
      end
      PLACE_LIST: begin
        if (pop_fire && pop_list == which_q) begin
          if (position_q == '0) begin
            place_d = PLACE_QUEUE;
            which_d = refill_port;
            position_d = refill_position;
          end else begin
            position_d = position_q - 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_q <= PLACE_FRESH;
      which_q <= 1'b0;
      position_q <= '0;
    end else begin
      place_q <= place_d;
      which_q <= which_d;
      position_q <= position_d;
    end
  end

  // Cells the unit counts as free, summed without wrapping
  logic [15:0] free_inside;

  always_comb begin
    free_inside = 16'(count[0]) + 16'(count[1]) + 16'(CELL_COUNT) - 16'(fresh) +
        16'(prefetch_level[0]) + 16'(prefetch_level[1]);
    if (hold_valid) begin
      free_inside = free_inside + 16'(hold_chain.length);
    end
  end

  // Single-cell pop meeting a splice, and the first splice after reset
  logic   meet;
  logic   meet_q;
  logic   meet_list_q;
  chain_t meet_chain_q;
  logic   spliced_q;

  assign meet = pop_fire && pop_single && splice_fire && splice_list == pop_list;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meet_q <= 1'b0;
      meet_list_q <= 1'b0;
      meet_chain_q <= '0;
      spliced_q <= 1'b0;
    end else begin
      meet_q <= meet;
      meet_list_q <= pop_list;
      meet_chain_q <= hold_chain;
      spliced_q <= spliced_q || splice_fire;
    end
  end

  // Link reads in flight per list
  logic [1:0][1:0] flights;

  always_comb begin
    flights = '0;
    for (int unsigned stage = 0; stage < LINK_LATENCY; stage++) begin
      if (u_free.flight_valid_q[stage]) begin
        flights[u_free.flight_list_q[stage]] = flights[u_free.flight_list_q[stage]] + 1'b1;
      end
    end
  end

  // Checked relations, one expression each
  logic on_list;
  logic at_head;
  logic count_right;
  logic fresh_right;
  logic handout_right;
  logic [NUM_PORTS-1:0] alloc_right;
  logic offer_right;
  logic refuse_right;
  logic distinct_right;
  logic [1:0] head_right;
  logic [1:0] tail_right;
  logic position_right;
  logic meet_right;
  logic first_splice_right;
  logic [NUM_PORTS-1:0] queue_right;
  logic hold_right;
  logic [1:0] flight_right;
  logic state_right;

  assign on_list = place_q == PLACE_LIST;
  assign at_head = on_list && position_q == '0;

  assign count_right = free_inside + 16'(held) == 16'(CELL_COUNT) && held == client_cells_q;
  assign fresh_right = (place_q == PLACE_FRESH) == (cell_count_t'(tracked) >= fresh);
  assign handout_right = !(refill_fire && refill_cell == tracked) ||
      (fresh != cell_count_t'(CELL_COUNT) ? place_q == PLACE_FRESH :
       at_head && which_q == pop_list);
  assign position_right = !on_list || position_q < count[which_q];
  assign meet_right = !meet_q || (count[meet_list_q] == cell_count_t'(meet_chain_q.length) &&
      head[meet_list_q] == meet_chain_q.head && tail[meet_list_q] == meet_chain_q.tail &&
      !pending[meet_list_q]);
  assign first_splice_right = !splice_fire || spliced_q ||
      (splice_into_empty && !splice_request_o && count[splice_list] == '0);

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      alloc_right[port] = (alloc_valid_o[port] && alloc_cell_o[port] == tracked) ==
          (offer_due[port] && place_q == PLACE_QUEUE && which_q == source_queue[port] &&
           position_q == cell_count_t'(source_second[port]));
    end
    for (int unsigned list = 0; list < 2; list++) begin
      head_right[list] = count[list] == '0 || pending[list] ||
          ((head[list] == tracked) == (at_head && which_q == list[0]));
      tail_right[list] = count[list] == '0 ||
          ((tail[list] == tracked) ==
           (on_list && which_q == list[0] && position_q == count[list] - 1'b1));
    end
  end

  assign offer_right = alloc_valid_o == offer_due;
  assign refuse_right = (alloc_ready_i & ~alloc_valid_o) == '0 ||
      4'(prefetch_level[0]) + 4'(prefetch_level[1]) < 4'($countones(
      alloc_ready_i
  ));
  assign distinct_right = alloc_take != '1 || alloc_cell_o[0] != tracked ||
      alloc_cell_o[1] != tracked;

  // Relations the induction needs besides the properties
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      queue_right[port] = prefetch_level[port] <= 3'd4;
      for (int unsigned slot = 0; slot < 4; slot++) begin
        if (slot < 32'(prefetch_level[port])) begin
          queue_right[port] = queue_right[port] &&
              ((prefetch_cell[port][slot] == tracked) ==
               (place_q == PLACE_QUEUE && which_q == port[0] &&
                position_q == cell_count_t'(slot)));
        end
      end
      if (place_q == PLACE_QUEUE && which_q == port[0]) begin
        queue_right[port] = queue_right[port] && position_q < cell_count_t'(prefetch_level[port]);
      end
    end
    for (int unsigned list = 0; list < 2; list++) begin
      flight_right[list] = (pending[list] == (flights[list] != '0)) && flights[list] <= 2'd1 &&
          (!pending[list] || count[list] != '0);
    end
  end

  assign hold_right = (place_q != PLACE_HOLD ||
      (hold_valid && position_q < cell_count_t'(hold_chain.length))) && (!hold_valid || (
      hold_chain.length != '0 &&
      (hold_chain.length != CHAIN_LEN_W'(1) || hold_chain.head == hold_chain.tail) &&
      ((hold_chain.head == tracked) == (place_q == PLACE_HOLD && position_q == '0)) &&
      ((hold_chain.tail == tracked) ==
       (place_q == PLACE_HOLD && position_q == cell_count_t'(hold_chain.length) - 1'b1))));

  assign state_right = place_q <= PLACE_LIST &&
      fresh <= cell_count_t'(CELL_COUNT) && held <= cell_count_t'(CELL_COUNT) &&
      count[0] <= cell_count_t'(CELL_COUNT) && count[1] <= cell_count_t'(CELL_COUNT) &&
      (!on_list || !pending[which_q] || position_q != '0 || head[which_q] != tracked) &&
      (spliced_q || (count == '0 && pending == '0)) &&
      u_free.empty_q == {count[1] == '0, count[0] == '0} &&
      u_free.single_q == {count[1] == cell_count_t'(1), count[0] == cell_count_t'(1)};

  // Cells offered back by the client
  cell_count_t offered;
  int unsigned tracked_offers;

  always_comb begin
    offered = '0;
    tracked_offers = 0;
    for (int unsigned source = 0; source < RETURN_PORTS; source++) begin
      if (ret_valid_i[source]) begin
        offered = offered + cell_count_t'(ret_chain_i[source].length);
        tracked_offers = tracked_offers + 32'(ret_tracked_i[source]);
      end
    end
  end

  // Proved properties
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      p_count : assert (count_right);
      p_fresh : assert (fresh_right);
      p_handout : assert (handout_right);
      p_alloc : assert (alloc_right == '1);
      p_offer : assert (offer_right);
      p_refuse : assert (refuse_right);
      p_distinct : assert (distinct_right);
      p_head : assert (head_right == '1);
      p_tail : assert (tail_right == '1);
      p_position : assert (position_right);
      p_meet : assert (meet_right);
      p_first_splice : assert (first_splice_right);
      p_queue : assert (queue_right == '1);
      p_hold : assert (hold_right);
      p_flight : assert (flight_right == '1);
      p_state : assert (state_right);
    end
  end

`ifdef FORMAL
  // Reset at the start
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Client and link port rules
  logic grants_right;
  logic link_right;
  logic [RETURN_PORTS-1:0] return_right;
  logic [RETURN_PORTS-1:0] return_held;
  logic [RETURN_PORTS-1:0] return_wait_q;
  chain_t [RETURN_PORTS-1:0] return_chain_q;
  logic [RETURN_PORTS-1:0] return_tracked_q;
  logic [RETURN_PORTS-1:0][CHAIN_LEN_W-1:0] return_position_q;

  assign grants_right = !(pop_grant_i && splice_grant_i) &&
      (!pop_grant_i || pop_request_o) && (!splice_grant_i || splice_request_o);
  assign link_right = !link_back ||
      ((link_rdata_i == tracked) == (at_head && which_q == link_back_list));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_wait_q <= '0;
    end else begin
      return_wait_q <= ret_valid_i & ~ret_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    return_chain_q <= ret_chain_i;
    return_tracked_q <= ret_tracked_i;
    return_position_q <= ret_tracked_position_i;
  end

  always_comb begin
    for (int unsigned source = 0; source < RETURN_PORTS; source++) begin
      return_right[source] = !ret_valid_i[source] || (
          ret_chain_i[source].length != '0 &&
          (ret_chain_i[source].length != CHAIN_LEN_W'(1) ||
           ret_chain_i[source].head == ret_chain_i[source].tail) &&
          (!ret_tracked_i[source] || (place_q == PLACE_CLIENT &&
           ret_tracked_position_i[source] < ret_chain_i[source].length &&
           tracked_offers == 1)) &&
          ((ret_chain_i[source].head == tracked) ==
           (ret_tracked_i[source] && ret_tracked_position_i[source] == '0)) &&
          ((ret_chain_i[source].tail == tracked) ==
           (ret_tracked_i[source] &&
            ret_tracked_position_i[source] == ret_chain_i[source].length - 1'b1)));
      return_held[source] = !return_wait_q[source] || (ret_valid_i[source] &&
          ret_chain_i[source] == return_chain_q[source] &&
          ret_tracked_i[source] == return_tracked_q[source] &&
          ret_tracked_position_i[source] == return_position_q[source]);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (grants_right);
      assume (link_right);
      assume (return_right == '1);
      assume (return_held == '1);
      assume (offered <= client_cells_q);
    end
  end

  // Reachability
  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      c_client : cover (place_q == PLACE_CLIENT);
      c_list : cover (on_list && position_q != '0);
      c_splice : cover (splice_request_o && splice_grant_i);
      c_borrow_second :
      cover (place_q == PLACE_QUEUE && position_q == cell_count_t'(1) && second_taken[which_q]);
      c_borrow_last :
      cover (place_q == PLACE_QUEUE && alloc_take[!which_q] &&
                             !own_waiting[!which_q] && head_taken[which_q] &&
                             position_q == '0);
      c_both_borrow : cover (alloc_take == '1 && (own_waiting != '1));
      c_refused : cover ((alloc_ready_i & ~alloc_valid_o) != '0 && own_waiting != '0);
    end
  end
`else
  // Client and link port rules
  m_grants :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !(pop_grant_i && splice_grant_i) and (pop_grant_i |-> pop_request_o) and
      (splice_grant_i |-> splice_request_o));

  m_link :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      link_back |-> (link_rdata_i == tracked) == (at_head && which_q == link_back_list));

  m_offered :
  assume property (@(posedge clk_i) disable iff (!rst_ni) offered <= client_cells_q);

  for (genvar source = 0; source < RETURN_PORTS; source++) begin : g_return
    m_return_chain :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ret_valid_i[source] |-> ret_chain_i[source].length != '0 &&
        (ret_chain_i[source].length != CHAIN_LEN_W'(1) ||
         ret_chain_i[source].head == ret_chain_i[source].tail) &&
        (ret_chain_i[source].head == tracked) ==
        (ret_tracked_i[source] && ret_tracked_position_i[source] == '0) &&
        (ret_chain_i[source].tail == tracked) ==
        (ret_tracked_i[source] &&
         ret_tracked_position_i[source] == ret_chain_i[source].length - 1'b1));

    m_return_tracked :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ret_valid_i[source] && ret_tracked_i[source] |-> place_q == PLACE_CLIENT &&
        ret_tracked_position_i[source] < ret_chain_i[source].length &&
        tracked_offers == 1);

    m_return_held :
    assume property (@(posedge clk_i) disable iff (!rst_ni)
        ret_valid_i[source] && !ret_ready_o[source] |=>
        ret_valid_i[source] && $stable(
        ret_chain_i[source]
    ) && $stable(
        ret_tracked_i[source]
    ) && $stable(
        ret_tracked_position_i[source]
    ));
  end

  // Properties
  p_count_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_inside + 16'(held) == 16'(CELL_COUNT) && held == client_cells_q);

  p_fresh_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      place_q == PLACE_FRESH |-> cell_count_t'(tracked) >= fresh);

  p_fresh_used_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      place_q != PLACE_FRESH |-> cell_count_t'(tracked) < fresh);

  p_handout_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refill_fire && refill_cell == tracked |->
      (fresh != cell_count_t'(CELL_COUNT) ? place_q == PLACE_FRESH :
       at_head && which_q == pop_list));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    p_alloc_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_o[port] && alloc_cell_o[port] == tracked |->
        place_q == PLACE_QUEUE && which_q == source_queue[port] &&
        position_q == cell_count_t'(source_second[port]));

    p_alloc_ready_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        offer_due[port] && place_q == PLACE_QUEUE && which_q == source_queue[port] &&
        position_q == cell_count_t'(source_second[port]) |->
        alloc_valid_o[port] && alloc_cell_o[port] == tracked);

    p_offer_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_o[port] == offer_due[port]);

    p_refuse_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_ready_i[port] && !alloc_valid_o[port] |->
        4'(prefetch_level[0]) + 4'(prefetch_level[1]) < 4'($countones(
        alloc_ready_i
    )));
  end

  p_distinct_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_take == '1 |-> alloc_cell_o[0] != alloc_cell_o[1]);

  for (genvar list = 0; list < 2; list++) begin : g_list
    p_head_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count[list] != '0 && !pending[list] |->
        (head[list] == tracked) == (at_head && which_q == list));

    p_tail_sva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count[list] != '0 |->
        (tail[list] == tracked) ==
        (on_list && which_q == list && position_q == count[list] - 1'b1));
  end

  p_position_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) on_list |-> position_q < count[which_q]);

  p_meet_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) meet |=> count[$past(
      pop_list
  )] == cell_count_t'($past(
      hold_chain.length
  )) && head[$past(
      pop_list
  )] == $past(
      hold_chain.head
  ) && tail[$past(
      pop_list
  )] == $past(
      hold_chain.tail
  ) && !pending[$past(
      pop_list
  )]);

  p_first_splice_sva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      splice_fire && !spliced_q |-> splice_into_empty && !splice_request_o &&
      count[splice_list] == '0);
`endif

endmodule
