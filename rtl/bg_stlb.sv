// Shared set-associative TLB with SRAM data, flop valid and PLRU bits, installs and fence scans.
module bg_stlb
  import bg_pkg::*;
#(
    parameter int unsigned SETS = 128,
    parameter int unsigned WAYS = 4,
    parameter int unsigned NUM_WALKERS = 2
) (
    input  logic              clk,
    input  logic              rst_n,
           bg_lookup_if.stlb  lookup,
           bg_install_if.stlb install[NUM_WALKERS],
           bg_inval_if.stlb   inval,
    output logic              busy
);

  localparam int unsigned INDEX_WIDTH = $clog2(SETS);
  localparam int unsigned TAG_WIDTH = VPN_WIDTH - INDEX_WIDTH;
  localparam int unsigned WAY_INDEX_WIDTH = $clog2(WAYS);
  localparam int unsigned PLRU_WIDTH = WAYS - 1;
  localparam int unsigned WALKER_INDEX_WIDTH = (NUM_WALKERS > 1) ? $clog2(NUM_WALKERS) : 1;
  localparam int unsigned AGE_WIDTH = 4;
  localparam logic [AGE_WIDTH-1:0] INSTALL_AGE_LIMIT = 4'd8;
  // A vaddr scan step waits at most one cycle behind lookups, which bounds a vaddr fence to two
  // cycles per set it reads while still letting most lookups through.
  localparam logic [AGE_WIDTH-1:0] SCAN_AGE_LIMIT = 4'd1;

  // One way of the SRAM word. The index bits of the VPN are implied by the set.
  typedef struct packed {
    logic [TAG_WIDTH-1:0]  tag;
    logic [ASID_WIDTH-1:0] asid;
    logic                  is_global;
    page_size_e            size;
    logic [PPN_WIDTH-1:0]  ppn;
    perm_t                 perm;
    logic [NUM_HARTS-1:0]  harts;
  } way_t;

  localparam int unsigned WORD_WIDTH = WAYS * $bits(way_t);

  typedef enum logic [1:0] {
    OP_LOOKUP  = 2'd0,
    OP_SCAN    = 2'd1,
    OP_INSTALL = 2'd2
  } op_e;

  if ((SETS < 2) || ((1 << INDEX_WIDTH) != SETS)) begin : g_bad_sets
    $error("bg_stlb: SETS must be a power of two of at least 2");
  end
  if ((WAYS < 2) || ((1 << WAY_INDEX_WIDTH) != WAYS)) begin : g_bad_ways
    $error("bg_stlb: WAYS must be a power of two of at least 2");
  end

  // INSTALL PORTS
  logic  [NUM_WALKERS-1:0]                install_valid;
  leaf_t [NUM_WALKERS-1:0]                install_leaf;
  logic  [NUM_WALKERS-1:0][NUM_HARTS-1:0] install_harts;
  logic  [NUM_WALKERS-1:0]                install_ready;

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_install_port
    assign install_valid[walker]      = install[walker].stlb_valid;
    assign install_leaf[walker]       = install[walker].stlb_leaf;
    assign install_harts[walker]      = install[walker].stlb_harts;
    assign install[walker].stlb_ready = install_ready[walker];
  end

  // STATE
  logic  [              SETS-1:0][      WAYS-1:0] valid_q;
  logic  [              SETS-1:0][PLRU_WIDTH-1:0] plru_q;
  logic  [              SETS-1:0]                 superpage_q;  // set holds a 64K, 2M or 1G entry

  logic  [       NUM_WALKERS-1:0][ AGE_WIDTH-1:0] install_age_q;

  logic  [         NUM_HARTS-1:0]                 fence_active_q;
  logic  [         NUM_HARTS-1:0]                 fence_use_vaddr_q;
  logic  [         NUM_HARTS-1:0]                 fence_use_asid_q;
  logic  [         NUM_HARTS-1:0][ VPN_WIDTH-1:0] fence_vpn_q;
  logic  [         NUM_HARTS-1:0][ASID_WIDTH-1:0] fence_asid_q;
  logic  [         NUM_HARTS-1:0][      SETS-1:0] scan_pending_q;
  logic  [       INDEX_WIDTH-1:0]                 scan_pointer_q;
  logic  [         AGE_WIDTH-1:0]                 scan_age_q;
  logic  [         NUM_HARTS-1:0]                 stlb_done_q;

  logic                                           s1_valid_q;
  op_e                                            s1_op_q;
  logic  [       INDEX_WIDTH-1:0]                 s1_index_q;
  logic  [  PORT_INDEX_WIDTH-1:0]                 s1_port_q;
  logic  [WALKER_INDEX_WIDTH-1:0]                 s1_walker_q;
  logic  [         NUM_HARTS-1:0]                 s1_scan_harts_q;
  logic  [         VPN_WIDTH-1:0]                 s1_vpn_q;
  logic  [        ASID_WIDTH-1:0]                 s1_asid_q;

  // FENCE ACCEPTANCE
  logic  [         NUM_HARTS-1:0]                 accept_global;
  logic  [         NUM_HARTS-1:0]                 fence_asid_only;
  logic                                           accept_any;
  logic                                           global_clear;

  for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_accept
    assign accept_global[hart] = inval.accept[hart] && !inval.use_vaddr[hart] &&
        !inval.use_asid[hart];
    assign fence_asid_only[hart] = fence_active_q[hart] && fence_use_asid_q[hart] &&
        !fence_use_vaddr_q[hart];
  end

  assign accept_any   = |inval.accept;
  assign global_clear = |accept_global;

  // NEXT SCAN SET
  logic [       SETS-1:0] scan_union;
  logic [INDEX_WIDTH-1:0] scan_set;
  logic                   scan_request;
  logic                   scan_urgent;

  always_comb begin
    logic [INDEX_WIDTH-1:0] lowest_any;
    logic [INDEX_WIDTH-1:0] lowest_from_pointer;
    logic                   found_from_pointer;

    scan_union = '0;
    for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
      scan_union |= scan_pending_q[hart];
    end

    lowest_any          = '0;
    lowest_from_pointer = '0;
    found_from_pointer  = 1'b0;
    for (int set = SETS - 1; set >= 0; set--) begin
      if (scan_union[set]) begin
        lowest_any = INDEX_WIDTH'(set);
        if (INDEX_WIDTH'(set) >= scan_pointer_q) begin
          lowest_from_pointer = INDEX_WIDTH'(set);
          found_from_pointer  = 1'b1;
        end
      end
    end

    scan_set     = found_from_pointer ? lowest_from_pointer : lowest_any;
    scan_request = |scan_union;
    scan_urgent  = (|fence_asid_only) || (scan_age_q >= SCAN_AGE_LIMIT);
  end

  // STAGE 0 ARBITRATION
  logic [         NUM_PORTS-1:0] lookup_choice;
  logic [  PORT_INDEX_WIDTH-1:0] lookup_port;
  logic                          lookup_requested;
  logic [       NUM_WALKERS-1:0] install_urgent_mask;
  logic [       NUM_WALKERS-1:0] install_candidates;
  logic [       NUM_WALKERS-1:0] install_choice;
  logic [WALKER_INDEX_WIDTH-1:0] install_walker;
  logic                          install_requested;
  logic                          install_urgent;
  logic                          sram_free;
  logic                          grant_scan;
  logic                          grant_install;
  logic                          grant_lookup;
  logic                          s1_install;
  logic                          s1_write;

  assign s1_install = s1_valid_q && (s1_op_q == OP_INSTALL);
  assign s1_write   = s1_install && !accept_any;
  assign sram_free  = !s1_install;

  bg_rr_arbiter #(
      .REQUESTORS(NUM_PORTS)
  ) u_lookup_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (lookup.req_valid),
      .update     (grant_lookup),
      .grant      (lookup_choice),
      .grant_index(lookup_port),
      .grant_valid(lookup_requested)
  );

  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_install_age
    assign install_urgent_mask[walker] = install_valid[walker] &&
        (install_age_q[walker] >= INSTALL_AGE_LIMIT);
  end

  // Installs are held back in an acceptance cycle because the walkers drop them there.
  assign install_candidates = accept_any ? '0 :
      (|install_urgent_mask) ? install_urgent_mask : install_valid;
  assign install_urgent = !accept_any && (|install_urgent_mask);

  bg_rr_arbiter #(
      .REQUESTORS(NUM_WALKERS)
  ) u_install_arbiter (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (install_candidates),
      .update     (grant_install),
      .grant      (install_choice),
      .grant_index(install_walker),
      .grant_valid(install_requested)
  );

  assign grant_scan = sram_free && scan_request &&
      (scan_urgent || (!install_urgent && !lookup_requested));
  assign grant_install = sram_free && install_requested && !grant_scan &&
      (install_urgent || !lookup_requested);
  assign grant_lookup = sram_free && lookup_requested && !grant_scan && !install_urgent;

  assign lookup.req_grant = grant_lookup ? lookup_choice : '0;

  // SRAM
  logic [INDEX_WIDTH-1:0] s0_index;
  logic                   sram_enable;
  logic [INDEX_WIDTH-1:0] sram_address;
  logic [ WORD_WIDTH-1:0] sram_write_data;
  logic [ WORD_WIDTH-1:0] sram_read_data;

  always_comb begin
    if (grant_scan) begin
      s0_index = scan_set;
    end else if (grant_install) begin
      s0_index = install_leaf[install_walker].vpn[INDEX_WIDTH-1:0];
    end else begin
      s0_index = lookup.req_vpn[lookup_port][INDEX_WIDTH-1:0];
    end
  end

  assign sram_enable  = grant_scan || grant_install || grant_lookup || s1_write;
  assign sram_address = s1_install ? s1_index_q : s0_index;

  bg_sram_sp #(
      .DEPTH(SETS),
      .WIDTH(WORD_WIDTH)
  ) u_sram (
      .clk         (clk),
      .enable      (sram_enable),
      .write_enable(s1_write),
      .address     (sram_address),
      .write_data  (sram_write_data),
      .read_data   (sram_read_data)
  );

  // STAGE 1 REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q      <= 1'b0;
      s1_op_q         <= OP_LOOKUP;
      s1_index_q      <= '0;
      s1_port_q       <= '0;
      s1_walker_q     <= '0;
      s1_scan_harts_q <= '0;
    end else begin
      s1_valid_q <= grant_scan || grant_install || grant_lookup;
      if (grant_scan) begin
        s1_op_q <= OP_SCAN;
        for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
          s1_scan_harts_q[hart] <= scan_pending_q[hart][scan_set];
        end
      end else if (grant_install) begin
        s1_op_q     <= OP_INSTALL;
        s1_walker_q <= install_walker;
      end else if (grant_lookup) begin
        s1_op_q   <= OP_LOOKUP;
        s1_port_q <= lookup_port;
      end
      if (grant_scan || grant_install || grant_lookup) begin
        s1_index_q <= s0_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_lookup) begin
      s1_vpn_q  <= lookup.req_vpn[lookup_port];
      s1_asid_q <= lookup.req_asid[lookup_port];
    end
  end

  // STAGE 1 WAYS
  way_t [WAYS-1:0] s1_ways;
  leaf_t [WAYS-1:0] s1_leaves;
  logic [WAYS-1:0] s1_valid_row;
  logic [PLRU_WIDTH-1:0] s1_plru_row;

  assign s1_ways      = sram_read_data;
  assign s1_valid_row = valid_q[s1_index_q];
  assign s1_plru_row  = plru_q[s1_index_q];

  for (genvar way = 0; way < WAYS; way++) begin : g_way_leaf
    assign s1_leaves[way] = '{
            vpn: {s1_ways[way].tag, s1_index_q},
            asid: s1_ways[way].asid,
            is_global: s1_ways[way].is_global,
            size: s1_ways[way].size,
            ppn: s1_ways[way].ppn,
            perm: s1_ways[way].perm
        };
  end

  // LOOKUP COMPARE
  logic  [            WAYS-1:0] s1_way_match;  // valid and covering, hart mask ignored
  logic  [            WAYS-1:0] s1_way_mine;  // and installed for the requesting hart
  logic  [            WAYS-1:0] s1_way_fenced;
  logic  [            WAYS-1:0] s1_way_hit;
  logic  [HART_INDEX_WIDTH-1:0] s1_hart;
  logic  [ WAY_INDEX_WIDTH-1:0] s1_hit_way;
  logic                         s1_lookup;
  logic                         s1_lookup_hit;
  leaf_t                        s1_hit_leaf;

  assign s1_lookup = s1_valid_q && (s1_op_q == OP_LOOKUP);
  assign s1_hart   = s1_port_q[PORT_INDEX_WIDTH-1-:HART_INDEX_WIDTH];

  always_comb begin
    s1_hit_way  = '0;
    s1_hit_leaf = '0;
    for (int unsigned way = 0; way < WAYS; way++) begin
      s1_way_match[way]  = s1_valid_row[way] && leaf_hits(s1_leaves[way], s1_vpn_q, s1_asid_q);
      s1_way_fenced[way] = 1'b0;
      for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
        if (fence_active_q[hart] && fence_covers(
                s1_leaves[way],
                fence_use_vaddr_q[hart],
                fence_use_asid_q[hart],
                fence_vpn_q[hart],
                fence_asid_q[hart]
            )) begin
          s1_way_fenced[way] = 1'b1;
        end
      end
      s1_way_mine[way] = s1_way_match[way] && s1_ways[way].harts[s1_hart];
      s1_way_hit[way]  = s1_way_mine[way] && !s1_way_fenced[way];
      if (s1_way_hit[way]) begin
        s1_hit_way  = WAY_INDEX_WIDTH'(way);
        s1_hit_leaf = s1_hit_leaf | s1_leaves[way];
      end
    end
  end

  assign s1_lookup_hit = s1_lookup && (|s1_way_hit);

  assign lookup.rsp_valid = s1_lookup;
  assign lookup.rsp_port = s1_port_q;
  assign lookup.rsp_hit = s1_lookup_hit;
  assign lookup.rsp_leaf = s1_hit_leaf;

  // SCAN COMPARE
  logic [WAYS-1:0] s1_way_scanned;
  logic            s1_scan;

  assign s1_scan = s1_valid_q && (s1_op_q == OP_SCAN);

  always_comb begin
    for (int unsigned way = 0; way < WAYS; way++) begin
      s1_way_scanned[way] = 1'b0;
      for (int unsigned hart = 0; hart < NUM_HARTS; hart++) begin
        if (s1_scan_harts_q[hart] && fence_covers(
                s1_leaves[way],
                fence_use_vaddr_q[hart],
                fence_use_asid_q[hart],
                fence_vpn_q[hart],
                fence_asid_q[hart]
            )) begin
          s1_way_scanned[way] = 1'b1;
        end
      end
    end
  end

  // INSTALL MERGE
  leaf_t                       new_leaf;
  logic  [      NUM_HARTS-1:0] new_harts;
  logic  [           WAYS-1:0] s1_way_identical;
  logic  [           WAYS-1:0] s1_way_overlap;
  logic  [WAY_INDEX_WIDTH-1:0] plru_victim;
  logic  [WAY_INDEX_WIDTH-1:0] install_way;
  way_t                        install_data;
  way_t  [           WAYS-1:0] merged_ways;
  way_t  [           WAYS-1:0] row_ways;

  // The walker holds its install until the write, so stage 1 reads it from the walker.
  assign new_leaf  = install_leaf[s1_walker_q];
  assign new_harts = install_harts[s1_walker_q];

  always_comb begin
    logic found_identical;
    logic found_overlap;
    logic found_invalid;
    logic [WAY_INDEX_WIDTH-1:0] identical_way;
    logic [WAY_INDEX_WIDTH-1:0] overlap_way;
    logic [WAY_INDEX_WIDTH-1:0] invalid_way;

    found_identical = 1'b0;
    found_overlap   = 1'b0;
    found_invalid   = 1'b0;
    identical_way   = '0;
    overlap_way     = '0;
    invalid_way     = '0;

    // Pick the first identical, overlapping or free way, in that order of preference.
    // Overlap holds the ASID test, so two global entries are identical under any ASID.
    for (int way = WAYS - 1; way >= 0; way--) begin
      s1_way_overlap[way] = s1_valid_row[way] && leaf_overlaps(s1_leaves[way], new_leaf);
      s1_way_identical[way] = s1_way_overlap[way] && (s1_leaves[way].size == new_leaf.size) &&
          (s1_leaves[way].is_global == new_leaf.is_global) &&
          (s1_leaves[way].ppn == new_leaf.ppn) && (s1_leaves[way].perm == new_leaf.perm);
      if (s1_way_identical[way]) begin
        found_identical = 1'b1;
        identical_way   = WAY_INDEX_WIDTH'(way);
      end
      if (s1_way_overlap[way]) begin
        found_overlap = 1'b1;
        overlap_way   = WAY_INDEX_WIDTH'(way);
      end
      if (!s1_valid_row[way]) begin
        found_invalid = 1'b1;
        invalid_way   = WAY_INDEX_WIDTH'(way);
      end
    end

    if (found_identical) begin
      install_way = identical_way;
    end else if (found_overlap) begin
      install_way = overlap_way;
    end else if (found_invalid) begin
      install_way = invalid_way;
    end else begin
      install_way = plru_victim;
    end

    install_data = '{
        tag: new_leaf.vpn[VPN_WIDTH-1:INDEX_WIDTH],
        asid: new_leaf.asid,
        is_global: new_leaf.is_global,
        size: new_leaf.size,
        ppn: new_leaf.ppn,
        perm: new_leaf.perm,
        harts: new_harts | (found_identical ? s1_ways[identical_way].harts : '0)
    };

    merged_ways = s1_ways;
    merged_ways[install_way] = install_data;
  end

  assign sram_write_data = merged_ways;
  assign row_ways = s1_write ? merged_ways : s1_ways;

  // ROW UPDATE
  logic [           WAYS-1:0] valid_row_next;
  logic                       superpage_row_next;
  logic                       row_write;
  logic                       plru_touch;
  logic [WAY_INDEX_WIDTH-1:0] plru_touch_way;
  logic [     PLRU_WIDTH-1:0] plru_row_next;
  logic [     PLRU_WIDTH-1:0] plru_state_unused;
  logic [WAY_INDEX_WIDTH-1:0] plru_victim_unused;

  always_comb begin
    valid_row_next     = s1_valid_row;
    superpage_row_next = 1'b0;
    if (s1_write) begin
      valid_row_next = s1_valid_row & ~s1_way_overlap;
      valid_row_next[install_way] = 1'b1;
    end else if (s1_scan) begin
      valid_row_next = s1_valid_row & ~s1_way_scanned;
    end
    for (int unsigned way = 0; way < WAYS; way++) begin
      if (valid_row_next[way] && (row_ways[way].size != PAGE_4K)) begin
        superpage_row_next = 1'b1;
      end
    end
  end

  assign row_write      = s1_write || s1_scan;
  assign plru_touch     = s1_write || s1_lookup_hit;
  assign plru_touch_way = s1_write ? install_way : s1_hit_way;

  // The victim comes from its own instance to keep it clear of the touch path.
  bg_plru_logic #(
      .WAYS(WAYS)
  ) u_plru_victim (
      .state      (s1_plru_row),
      .touch_valid(1'b0),
      .touch_way  ('0),
      .state_next (plru_state_unused),
      .victim     (plru_victim)
  );

  bg_plru_logic #(
      .WAYS(WAYS)
  ) u_plru_update (
      .state      (s1_plru_row),
      .touch_valid(plru_touch),
      .touch_way  (plru_touch_way),
      .state_next (plru_row_next),
      .victim     (plru_victim_unused)
  );

  for (genvar set = 0; set < SETS; set++) begin : g_set
    always_ff @(posedge clk) begin
      if (!rst_n || inval.clear_all) begin
        valid_q[set]     <= '0;
        plru_q[set]      <= '0;
        superpage_q[set] <= 1'b0;
      end else begin
        if (global_clear) begin
          valid_q[set]     <= '0;
          superpage_q[set] <= 1'b0;
        end else if (row_write && (s1_index_q == INDEX_WIDTH'(set))) begin
          valid_q[set]     <= valid_row_next;
          superpage_q[set] <= superpage_row_next;
        end
        if (plru_touch && (s1_index_q == INDEX_WIDTH'(set))) begin
          plru_q[set] <= plru_row_next;
        end
      end
    end
  end

  // INSTALL HANDSHAKE
  // Ready is the write itself. A walker keeps its leaf on offer until then, and drops it
  // instead when a fence is accepted, which also cancels a write in that cycle.
  for (genvar walker = 0; walker < NUM_WALKERS; walker++) begin : g_install
    assign install_ready[walker] = s1_write && (s1_walker_q == WALKER_INDEX_WIDTH'(walker));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        install_age_q[walker] <= '0;
      end else if (!install_valid[walker] || install_ready[walker] ||
                   (grant_install && install_choice[walker])) begin
        install_age_q[walker] <= '0;
      end else if (install_age_q[walker] < INSTALL_AGE_LIMIT) begin
        install_age_q[walker] <= install_age_q[walker] + 1'b1;
      end
    end
  end

  // FENCE STATE
  logic [NUM_HARTS-1:0] fence_finish;

  for (genvar hart = 0; hart < NUM_HARTS; hart++) begin : g_fence
    logic [SETS-1:0] own_set;

    assign own_set = SETS'(1) << inval.vpn[hart][INDEX_WIDTH-1:0];
    assign fence_finish[hart] = fence_active_q[hart] &&
        ((scan_pending_q[hart] == '0) || global_clear);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fence_active_q[hart] <= 1'b0;
        scan_pending_q[hart] <= '0;
        stlb_done_q[hart]    <= 1'b0;
      end else begin
        stlb_done_q[hart] <= fence_finish[hart] || (inval.accept[hart] && global_clear);
        if (global_clear) begin
          fence_active_q[hart] <= 1'b0;
          scan_pending_q[hart] <= '0;
        end else if (inval.accept[hart]) begin
          fence_active_q[hart] <= 1'b1;
          scan_pending_q[hart] <= inval.use_vaddr[hart] ? (superpage_q | own_set) : '1;
        end else begin
          if (fence_finish[hart]) begin
            fence_active_q[hart] <= 1'b0;
          end
          if (grant_scan) begin
            scan_pending_q[hart][scan_set] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (inval.accept[hart]) begin
        fence_use_vaddr_q[hart] <= inval.use_vaddr[hart];
        fence_use_asid_q[hart]  <= inval.use_asid[hart];
        fence_vpn_q[hart]       <= inval.vpn[hart];
        fence_asid_q[hart]      <= inval.asid[hart];
      end
    end
  end

  assign inval.stlb_done = stlb_done_q;

  // SCAN POINTER AND AGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_pointer_q <= '0;
      scan_age_q     <= '0;
    end else begin
      if (grant_scan) begin
        scan_pointer_q <= scan_set + 1'b1;
      end
      if (!scan_request || grant_scan) begin
        scan_age_q <= '0;
      end else if (scan_age_q < SCAN_AGE_LIMIT) begin
        scan_age_q <= scan_age_q + 1'b1;
      end
    end
  end

  assign busy = |fence_active_q;

endmodule
