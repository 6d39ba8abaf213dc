// The cell manager owns the 8,192 cells of the shared buffer and their links.
// Cells live in two bank groups (cell c is row c >> 1 of group c[0]) and links,
// each a next cell and a byte count, in one single-port link RAM. Unpack link
// reads and the rest (port link writes first, then joins taking turns with
// free-list pops and splices) share the link RAM. Free cells reach each port
// through a prefetch queue and come back as chains, and cells are corrected as
// they are read.
`include "bby_assert.svh"

module bby_cellmgr
  import bby_pkg::*;
#(
    parameter int unsigned RETURN_PORTS = 6
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Allocation
    output logic           [   NUM_PORTS-1:0] alloc_valid_o,
    output cell_t          [   NUM_PORTS-1:0] alloc_cell_o,
    input  logic           [   NUM_PORTS-1:0] alloc_ready_i,
    // Cell writes
    input  logic           [   NUM_PORTS-1:0] wr_valid_i,
    input  cell_write_t    [   NUM_PORTS-1:0] wr_i,
    output logic           [   NUM_PORTS-1:0] wr_ready_o,
    // Joins of fragment tails
    input  logic                              join_valid_i,
    input  link_write_t                       join_i,
    output logic                              join_ready_o,
    // Cell reads
    input  logic                              rd_req_valid_i,
    input  cell_t                             rd_req_cell_i,
    output logic                              rd_req_ready_o,
    output logic                              rd_rsp_valid_o,
    output cell_read_rsp_t                    rd_rsp_o,
    // Decode outcome of each read
    output logic           [ ECC_COUNT_W-1:0] ecc_corrected_o,
    output logic           [ ECC_COUNT_W-1:0] ecc_uncorrectable_o,
    output logic                              ecc_log_valid_o,
    output ecc_log_t                          ecc_log_o,
    // Chain returns, the parsers first
    input  logic           [RETURN_PORTS-1:0] ret_valid_i,
    input  chain_t         [RETURN_PORTS-1:0] ret_chain_i,
    output logic           [RETURN_PORTS-1:0] ret_ready_o,
    // Occupancy
    output logic           [CELL_COUNT_W-1:0] free_count_o,
    output logic           [CELL_COUNT_W-1:0] high_water_o,
    input  logic                              high_water_clear_i
);

  // A frame of c cells costs the link RAM c pops, c - 1 link writes, one
  // splice and at most c reads. At one beat per cycle on both ports the worst
  // frames have two cells in 14 beats, for 2 x 6 / 14 = 0.86 accesses per
  // cycle. A one-cell fragment comes at most every 8 beats per port and costs
  // a pop, a read and one join or splice, for 2 x 3 / 8 = 0.75. Link writes
  // come at most one in 6 cycles per port, so a queue of two never fills.
  localparam int unsigned LINK_LATENCY = RAM_READ_LATENCY + 1;
  localparam int unsigned BANK_LATENCY = RAM_READ_LATENCY + 2;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned LINK_QUEUE_DEPTH = 2;
  localparam int unsigned READ_SLOTS = 4;
  localparam int unsigned LINK_LEVEL_W = $clog2(LINK_QUEUE_DEPTH + 1);

  // Bank groups
  // Each port's write is registered whole every cycle, so the groups steer a
  // granted write into their banks from flops one cycle after the grant.
  logic [BANK_GROUPS-1:0][NUM_PORTS-1:0] group_write_valid;
  logic [BANK_GROUPS-1:0][NUM_PORTS-1:0] group_write_grant;
  logic [BANK_GROUPS-1:0] read_bank_request;
  logic [BANK_GROUPS-1:0] read_bank_grant;
  logic [BANK_ADDR_W-1:0] read_bank_row;
  logic [BANK_GROUPS-1:0][CELL_WORDS-1:0][CODE_W-1:0] bank_code;
  logic [NUM_PORTS-1:0][BANK_ADDR_W-1:0] port_row_q;
  logic [NUM_PORTS-1:0][CELL_WORDS-1:0][CODE_W-1:0] port_code_q;
  logic [NUM_PORTS-1:0] link_queue_full;

  always_comb begin
    for (int unsigned group = 0; group < BANK_GROUPS; group++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        group_write_valid[group][port] = wr_valid_i[port] && !link_queue_full[port] &&
            wr_i[port].cell_id[0] == group[0];
      end
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      wr_ready_o[port] = group_write_grant[wr_i[port].cell_id[0]][port];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_row_q[port]  <= wr_i[port].cell_id[CELL_W-1:1];
      port_code_q[port] <= wr_i[port].code;
    end
  end

  for (genvar group = 0; group < BANK_GROUPS; group++) begin : g_group
    bby_cellmgr_group u_group (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .write_valid_i(group_write_valid[group]),
        .write_grant_o(group_write_grant[group]),
        .read_valid_i (read_bank_request[group]),
        .read_row_i   (read_bank_row),
        .read_grant_o (read_bank_grant[group]),
        .port_row_i   (port_row_q),
        .port_code_i  (port_code_q),
        .read_code_o  (bank_code[group])
    );
  end

  // Link entry, the next cell and the bytes held by this cell
  typedef struct packed {
    cell_t                   next;
    logic [LINK_BYTES_W-1:0] bytes;
  } link_entry_t;

  localparam logic [LINK_BYTES_W-1:0] FULL_CELL = LINK_BYTES_W'(CELL_BYTES);

  // Link writes of cell writes
  logic [NUM_PORTS-1:0] link_queue_push;
  logic [NUM_PORTS-1:0] link_queue_empty;
  logic [NUM_PORTS-1:0] link_queue_pop;
  logic [NUM_PORTS-1:0][LINK_LEVEL_W-1:0] link_queue_level;
  cell_t [NUM_PORTS-1:0] link_queue_id;
  cell_t [NUM_PORTS-1:0] link_queue_next;
  logic [NUM_PORTS-1:0][LINK_LEVEL_W-1:0] link_owed;
  cell_t read_link_cell;
  logic [NUM_PORTS-1:0] link_lookup_hit;
  cell_t [NUM_PORTS-1:0] link_lookup_next;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_link_queue
    assign link_queue_push[port] = wr_valid_i[port] && wr_ready_o[port] && wr_i[port].has_next;

    bby_cellmgr_link #(
        .DEPTH(LINK_QUEUE_DEPTH)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .push_i       (link_queue_push[port]),
        .push_id_i    (wr_i[port].cell_id),
        .push_next_i  (wr_i[port].next),
        .pop_i        (link_queue_pop[port]),
        .head_id_o    (link_queue_id[port]),
        .head_next_o  (link_queue_next[port]),
        .empty_o      (link_queue_empty[port]),
        .full_o       (link_queue_full[port]),
        .level_o      (link_queue_level[port]),
        .lookup_id_i  (read_link_cell),
        .lookup_hit_o (link_lookup_hit[port]),
        .lookup_next_o(link_lookup_next[port])
    );
  end

  // A returned chain is spliced only after the link writes queued before it,
  // so a pop never reads a link that is still queued. It takes this count,
  // which includes the writes of the current cycle, and counts it down as the
  // queues drain.
  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      link_owed[port] = link_queue_level[port] + LINK_LEVEL_W'(link_queue_push[port]) -
          LINK_LEVEL_W'(link_queue_pop[port]);
    end
  end

  // Queued link of the cell that a read looks up, from either port
  logic  link_forward_hit;
  cell_t link_forward_next;

  always_comb begin
    link_forward_hit  = |link_lookup_hit;
    link_forward_next = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (link_lookup_hit[port]) begin
        link_forward_next = link_lookup_next[port];
      end
    end
  end

  // Free lists and prefetch
  logic pop_request;
  cell_t pop_cell;
  logic splice_request;
  cell_t splice_tail;
  cell_t splice_head;
  link_entry_t link_rdata;
  logic [NUM_PORTS-1:0] write_grant;
  logic pop_grant;
  logic splice_grant;
  logic read_link_grant;
  logic refill_urgent;

  bby_cellmgr_free #(
      .RETURN_PORTS  (RETURN_PORTS),
      .URGENT_SOURCES(NUM_PORTS),
      .PREFETCH_DEPTH(PREFETCH_DEPTH),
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
      .link_owed_i       (link_owed),
      .link_done_i       (link_queue_pop),
      .pop_request_o     (pop_request),
      .pop_cell_o        (pop_cell),
      .pop_grant_i       (pop_grant),
      .splice_request_o  (splice_request),
      .splice_tail_o     (splice_tail),
      .splice_head_o     (splice_head),
      .splice_grant_i    (splice_grant),
      .link_rdata_i      (link_rdata.next),
      .refill_urgent_o   (refill_urgent),
      .free_count_o      (free_count_o),
      .high_water_o      (high_water_o),
      .high_water_clear_i(high_water_clear_i)
  );

  // Unpack reads
  logic read_link_request;
  logic read_turn_q;

  bby_cellmgr_read #(
      .SLOTS       (READ_SLOTS),
      .LINK_LATENCY(LINK_LATENCY),
      .BANK_LATENCY(BANK_LATENCY)
  ) u_read (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .rd_req_valid_i     (rd_req_valid_i),
      .rd_req_cell_i      (rd_req_cell_i),
      .rd_req_ready_o     (rd_req_ready_o),
      .rd_rsp_valid_o     (rd_rsp_valid_o),
      .rd_rsp_o           (rd_rsp_o),
      .ecc_corrected_o    (ecc_corrected_o),
      .ecc_uncorrectable_o(ecc_uncorrectable_o),
      .ecc_log_valid_o    (ecc_log_valid_o),
      .ecc_log_o          (ecc_log_o),
      .link_request_o     (read_link_request),
      .link_cell_o        (read_link_cell),
      .link_grant_i       (read_link_grant),
      .link_sure_i        (read_turn_q),
      .forward_hit_i      (link_forward_hit),
      .forward_next_i     (link_forward_next),
      .link_rdata_i       (link_rdata.next),
      .link_bytes_i       (link_rdata.bytes),
      .bank_request_o     (read_bank_request),
      .bank_row_o         (read_bank_row),
      .bank_grant_i       (read_bank_grant),
      .bank_code_i        (bank_code)
  );

  // Link port order
  // Reads and the others take turns at first place, so each side gets the
  // port at least every other cycle. A read takes a still-queued link from
  // its queue and never waits for link writes. Every queued link write goes
  // before any join, pop or splice, which could otherwise follow a stale link.
  // A join writes the tail of a fragment that only the reassembly unit holds,
  // so no pop or splice can reach that entry. Joins alternate with pops and
  // splices, and wait behind them while a prefetch queue runs low, to keep a
  // burst of joins from starving the ports.
  logic  link_write_waiting;
  logic  free_request;
  logic  maintenance_request;
  logic  read_link_turn;
  logic  maintenance_turn;
  logic  write_port;
  logic  join_first;
  logic  splice_first;
  logic  join_grant;
  cell_t join_cell;
  logic  write_turn_q;
  logic  join_turn_q;
  logic  splice_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= 1'b0;
    end else begin
      read_turn_q <= !read_turn_q;
    end
  end

  assign link_write_waiting = !(&link_queue_empty);
  assign join_cell = join_i.cell_id;
  assign free_request = pop_request || splice_request;
  assign maintenance_request = link_write_waiting || join_valid_i || free_request;
  assign read_link_grant = read_link_request && (read_turn_q || !maintenance_request);

  // The others are held off by the read's turn rather than by its grant, so
  // the pop and splice requests need not pass through the read grant.
  assign read_link_turn = read_link_request && read_turn_q;
  assign maintenance_turn = !read_link_turn;

  // Port 1 writes first only after a write of port 0, a join goes first only
  // after a pop or splice, and a splice goes first only after a pop
  assign write_port = link_queue_empty[0] || (write_turn_q && !link_queue_empty[1]);
  assign join_first = join_valid_i && ((join_turn_q && !refill_urgent) || !free_request);
  assign splice_first = splice_request && (splice_turn_q || !pop_request);

  always_comb begin
    write_grant = '0;
    write_grant[write_port] = maintenance_turn && link_write_waiting;
  end

  assign join_grant = maintenance_turn && !link_write_waiting && join_first;
  assign splice_grant = maintenance_turn && !link_write_waiting && !join_first && splice_first;
  assign pop_grant = maintenance_turn && !link_write_waiting && !join_first && pop_request &&
      !splice_first;
  assign link_queue_pop = write_grant;

  // The join is taken in the cycle it wins the link port. Its write reaches
  // the command register at the end of this cycle, ahead of every later access.
  assign join_ready_o = join_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_turn_q  <= 1'b0;
      join_turn_q   <= 1'b0;
      splice_turn_q <= 1'b0;
    end else if (maintenance_turn && maintenance_request) begin
      write_turn_q <= write_grant[0];
      if (!link_write_waiting) begin
        join_turn_q <= !join_grant;
      end
      if (!link_write_waiting && !join_first) begin
        splice_turn_q <= pop_grant;
      end
    end
  end

  // Link command register
  // The address and data are chosen from the requests alone, without the
  // grants, to keep the grant logic off this path. They only matter in a
  // cycle with a grant, which picks the same source.
  logic link_enable_q;
  logic link_write_q;
  cell_t link_address_q, link_address_d;
  link_entry_t link_wdata_q, link_wdata_d;

  always_comb begin
    if (read_link_turn || !maintenance_request) begin
      link_address_d = read_link_cell;
    end else if (link_write_waiting) begin
      link_address_d = link_queue_id[write_port];
    end else if (join_first) begin
      link_address_d = join_cell;
    end else if (splice_first) begin
      link_address_d = splice_tail;
    end else begin
      link_address_d = pop_cell;
    end

    // Free cells hold no bytes, and a splice writes a full count only to keep
    // every entry in range
    link_wdata_d.bytes = FULL_CELL;
    if (link_write_waiting) begin
      link_wdata_d.next = link_queue_next[write_port];
    end else if (join_first) begin
      link_wdata_d.next  = join_i.next;
      link_wdata_d.bytes = join_i.bytes;
    end else begin
      link_wdata_d.next = splice_head;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_enable_q <= 1'b0;
      link_write_q  <= 1'b0;
    end else begin
      link_enable_q <= read_link_grant || (maintenance_turn && maintenance_request);
      link_write_q  <= |write_grant || join_grant || splice_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    link_address_q <= link_address_d;
    link_wdata_q   <= link_wdata_d;
  end

  bby_ram_sp #(
      .DEPTH(CELL_COUNT),
      .WIDTH($bits(link_entry_t)),
      .MACRO("fakeram7_2048x39")
  ) u_link_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (link_enable_q),
      .we_i   (link_write_q),
      .addr_i (link_address_q),
      .wdata_i(link_wdata_q),
      .rdata_o(link_rdata)
  );

  // Assertions
  // verilog_format: off
  // Cells out of the free pool: in a prefetch queue or allocated
`ifndef SYNTHESIS
  logic [CELL_COUNT-1:0] out_q;
  cell_t shadow_link_q[CELL_COUNT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (u_free.prefetch_push[port]) begin
          assert (!out_q[u_free.refill_cell])
          else $error("cell %0d handed out twice", u_free.refill_cell);
          out_q[u_free.refill_cell] <= 1'b1;
        end
        if (alloc_valid_o[port] && alloc_ready_i[port]) begin
          assert (out_q[alloc_cell_o[port]])
          else $error("cell %0d allocated but never taken from a free list", alloc_cell_o[port]);
        end
        if (wr_valid_i[port] && wr_ready_o[port]) begin
          assert (out_q[wr_i[port].cell_id])
          else $error("port %0d wrote free cell %0d", port, wr_i[port].cell_id);
        end
      end
      for (int unsigned source = 0; source < RETURN_PORTS; source++) begin
        if (ret_valid_i[source] && ret_ready_o[source]) begin
          automatic cell_t walk = ret_chain_i[source].head;
          for (int unsigned step = 0; step < ret_chain_i[source].length; step++) begin
            assert (out_q[walk])
            else $error("source %0d returned free cell %0d", source, walk);
            out_q[walk] <= 1'b0;
            if (step + 1 < ret_chain_i[source].length) begin
              walk = shadow_link_q[walk];
            end
          end
          assert (walk == ret_chain_i[source].tail)
          else $error("source %0d returned a chain whose links do not reach its tail", source);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (link_queue_push[port]) begin
        shadow_link_q[wr_i[port].cell_id] <= wr_i[port].next;
      end
    end
    if (join_valid_i && join_ready_o) begin
      shadow_link_q[join_cell] <= join_i.next;
    end
  end

  // Joins only link cells that are out of the pool
  always_ff @(posedge clk_i) begin
    if (rst_ni && join_valid_i && join_ready_o) begin
      assert (out_q[join_cell] && out_q[join_i.next])
      else $error("join links free cell %0d or %0d", join_cell, join_i.next);
    end
  end
`endif

  // A read that takes its link from a link-write queue
  `BBY_COVER(c_read_forwarded, read_link_grant && link_forward_hit)

  `BBY_ASSERT_INIT(a_two_ports, NUM_PORTS == 2,
      "bby_cellmgr: the link port order is written for two ports")

  `BBY_ASSERT(a_link_one_access,
      $onehot0({read_link_grant, write_grant, join_grant, pop_grant, splice_grant}))

  // The command register holds what the granted source asked for, although
  // its address and data are chosen without the grants
  `BBY_ASSERT(a_link_read_command,
      read_link_grant |=> link_enable_q && !link_write_q && link_address_q == $past(read_link_cell))

  `BBY_ASSERT(a_link_pop_command,
      pop_grant |=> link_enable_q && !link_write_q && link_address_q == $past(pop_cell))

  `BBY_ASSERT(a_link_splice_command,
      splice_grant |=> link_enable_q && link_write_q && link_address_q == $past(splice_tail)
      && link_wdata_q.next == $past(splice_head))

  `BBY_ASSERT(a_link_join_command,
      join_grant |=> link_enable_q && link_write_q && link_address_q == $past(join_cell)
      && link_wdata_q.next == $past(join_i.next) && link_wdata_q.bytes == $past(join_i.bytes))

  `BBY_ASSERT(a_join_bytes, join_valid_i |-> join_i.bytes inside {[1 : CELL_BYTES]})

  `BBY_ASSERT(a_join_held, join_valid_i && !join_ready_o |=> join_valid_i && $stable(join_i))

  // A join that went ahead of a waiting pop or splice is never followed by a
  // second one before a pop or splice is granted
`ifndef SYNTHESIS
  logic join_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_ahead_q <= 1'b0;
    end else if (pop_grant || splice_grant) begin
      join_ahead_q <= 1'b0;
    end else if (join_grant && free_request) begin
      join_ahead_q <= 1'b1;
    end
  end

  `BBY_ASSERT(a_join_alternates, join_grant && free_request |-> !join_ahead_q)
`endif

  `BBY_ASSERT(a_join_waits_when_urgent, refill_urgent && free_request |-> !join_grant)
  `BBY_COVER(c_join_held_by_refill, refill_urgent && join_valid_i && pop_grant)

  `BBY_COVER(c_join_beside_pop, join_grant && pop_request)

  `BBY_ASSERT(a_link_bytes_in_range,
      link_enable_q && link_write_q |-> link_wdata_q.bytes inside {[1 : CELL_BYTES]})

`ifndef SYNTHESIS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_link_write_command
    `BBY_ASSERT(a_link_write_command,
        write_grant[port] |=> link_enable_q && link_write_q
        && link_address_q == $past(link_queue_id[port]) && link_wdata_q.next == $past(link_queue_next[port])
        && link_wdata_q.bytes == FULL_CELL)
  end
`endif

  `BBY_ASSERT(a_read_response_known, !$isunknown(rd_rsp_valid_o))

`ifndef SYNTHESIS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_write_handshake
    `BBY_ASSERT(a_write_held,
        wr_valid_i[port] && !wr_ready_o[port] |=> wr_valid_i[port] && $stable(wr_i[port]))
  end
`endif
  // verilog_format: on

endmodule
