// Miss entries and waiting loads

`include "ceu_defs.vh"

module ceu_lsu_miss #(
    parameter PAY_W   = 119,
    parameter ENTRIES = `CEU_MISS_ENTRIES,
    parameter SLOTS   = 2 * ENTRIES,
    parameter ENTRY_W = $clog2(ENTRIES),
    parameter SLOT_W  = $clog2(SLOTS)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    // Tag stage key, matched in the lookup stage
    input  wire [      `CEU_CTX_W-1:0] read_ctx,
    input  wire [`CEU_LINE_ADDR_W-2:0] read_region,
    input  wire                        read_half,
    output wire                        look_match,
    output wire [         ENTRY_W-1:0] look_entry,
    output wire [                 1:0] look_out,
    output wire [                 1:0] look_mark,
    output wire [                 1:0] look_wait,
    output wire                        free_valid,
    output wire [         ENTRY_W-1:0] free_entry,
    output wire                        slot_free_valid,
    // Lookup stage updates
    input  wire                        alloc_valid,
    input  wire                        alloc_pair,
    input  wire                        add_valid,
    input  wire                        link_valid,
    input  wire [           PAY_W-1:0] link_payload,
    input  wire                        mark_valid,
    input  wire [   `CEU_CONTEXTS-1:0] inval_now,
    // Fill completion of one line
    input  wire                        fill_valid,
    input  wire [         ENTRY_W-1:0] fill_entry,
    input  wire                        fill_half,
    output wire                        fill_wait,
    output wire [          SLOT_W-1:0] fill_head,
    output wire [          SLOT_W-1:0] fill_tail,
    // Entry of a fill, read a cycle ahead of the fill
    input  wire [         ENTRY_W-1:0] lead_entry,
    input  wire                        lead_half,
    output wire                        lead_out,
    output wire                        lead_mark,
    output wire [      `CEU_CTX_W-1:0] lead_ctx,
    output wire [`CEU_LINE_ADDR_W-2:0] lead_region,
    // Serving of waiting loads
    input  wire                        serve_read_valid,
    input  wire [          SLOT_W-1:0] serve_read_slot,
    output wire [          SLOT_W-1:0] serve_next,
    output wire [           PAY_W-1:0] serve_payload,
    input  wire                        serve_release_valid,
    input  wire [          SLOT_W-1:0] serve_release_slot,
    // Status
    output wire [         ENTRIES-1:0] entry_valid,
    output wire [           SLOTS-1:0] slot_valid,
    output wire [   `CEU_CONTEXTS-1:0] ctx_busy
);

  localparam CTX_W = `CEU_CTX_W;
  localparam REGION_W = `CEU_LINE_ADDR_W - 1;
  localparam CTXS = `CEU_CONTEXTS;

  // Keep the lookup stage's own copy of the key, so that no input port
  // reaches the match outputs or the entry registers in one cycle
  reg [   CTX_W-1:0] look_ctx_reg;
  reg [REGION_W-1:0] look_region_reg;
  reg                look_half_reg;

  always @(posedge clk) begin
    look_ctx_reg    <= read_ctx;
    look_region_reg <= read_region;
    look_half_reg   <= read_half;
  end

  wire [   CTX_W-1:0] look_ctx = look_ctx_reg;
  wire [REGION_W-1:0] look_region = look_region_reg;
  wire                look_half = look_half_reg;

  // Entry state; an entry is in use while either line has a read out
  reg  [         1:0] out_reg                       [0:ENTRIES-1];
  reg  [         1:0] mark_reg                      [0:ENTRIES-1];
  reg  [         1:0] wait_reg                      [0:ENTRIES-1];
  reg  [   CTX_W-1:0] ctx_reg                       [0:ENTRIES-1];
  reg  [REGION_W-1:0] region_reg                    [0:ENTRIES-1];
  reg  [  SLOT_W-1:0] head_reg                      [0:ENTRIES-1] [0:1];
  reg  [  SLOT_W-1:0] tail_reg                      [0:ENTRIES-1] [0:1];

  // Waiting load slots, linked per entry line
  reg  [   SLOTS-1:0] slot_valid_reg;
  reg  [  SLOT_W-1:0] next_reg                      [  0:SLOTS-1];

  wire [ ENTRIES-1:0] match_vec;
  wire [ ENTRIES-1:0] used_vec;

  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_match
      assign used_vec[entry] = |out_reg[entry];
      assign match_vec[entry] = used_vec[entry] && (ctx_reg[entry] == look_ctx) &&
                                (region_reg[entry] == look_region);
    end
  endgenerate

  // Encode the single matching entry
  reg     [ENTRY_W-1:0] match_index;
  reg     [ENTRY_W-1:0] free_index;
  reg                   free_found;
  reg     [ SLOT_W-1:0] slot_index;
  reg                   slot_found;
  integer               index;

  always @(*) begin
    match_index = {ENTRY_W{1'b0}};
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (match_vec[index]) begin
        match_index = match_index | index[ENTRY_W-1:0];
      end
    end
  end

  // Pick the lowest free entry and the lowest free slot
  always @(*) begin
    free_index = {ENTRY_W{1'b0}};
    free_found = 1'b0;
    for (index = ENTRIES - 1; index >= 0; index = index - 1) begin
      if (!used_vec[index]) begin
        free_index = index[ENTRY_W-1:0];
        free_found = 1'b1;
      end
    end
  end

  always @(*) begin
    slot_index = {SLOT_W{1'b0}};
    slot_found = 1'b0;
    for (index = SLOTS - 1; index >= 0; index = index - 1) begin
      if (!slot_valid_reg[index]) begin
        slot_index = index[SLOT_W-1:0];
        slot_found = 1'b1;
      end
    end
  end

  // Read the matching entry's line bits by AND-OR, since at most one matches
  reg [1:0] match_out;
  reg [1:0] match_mark;
  reg [1:0] match_wait;
  always @(*) begin
    match_out  = 2'b00;
    match_mark = 2'b00;
    match_wait = 2'b00;
    for (index = 0; index < ENTRIES; index = index + 1) begin
      match_out  = match_out | ({2{match_vec[index]}} & out_reg[index]);
      match_mark = match_mark | ({2{match_vec[index]}} & mark_reg[index]);
      match_wait = match_wait | ({2{match_vec[index]}} & wait_reg[index]);
    end
  end

  assign look_match = |match_vec;
  assign look_entry = match_index;
  assign look_out = match_out;
  assign look_mark = match_mark;
  assign look_wait = match_wait;
  assign free_valid = free_found;
  assign free_entry = free_index;
  assign slot_free_valid = slot_found;

  assign fill_wait = wait_reg[fill_entry][fill_half];
  assign fill_head = head_reg[fill_entry][fill_half];
  assign fill_tail = tail_reg[fill_entry][fill_half];
  assign lead_out = out_reg[lead_entry][lead_half];
  assign lead_mark = mark_reg[lead_entry][lead_half];
  assign lead_ctx = ctx_reg[lead_entry];
  assign lead_region = region_reg[lead_entry];

  // Target of a link: the new entry or the matching one
  wire    [ENTRY_W-1:0] link_entry = alloc_valid ? free_index : match_index;
  wire                  link_append = !alloc_valid && wait_reg[match_index][look_half];
  wire    [ SLOT_W-1:0] link_tail = tail_reg[match_index][look_half];

  // Update the entries
  integer               e;
  integer               h;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        out_reg[e]    <= 2'b00;
        mark_reg[e]   <= 2'b00;
        wait_reg[e]   <= 2'b00;
        ctx_reg[e]    <= {CTX_W{1'b0}};
        region_reg[e] <= {REGION_W{1'b0}};
        for (h = 0; h < 2; h = h + 1) begin
          head_reg[e][h] <= {SLOT_W{1'b0}};
          tail_reg[e][h] <= {SLOT_W{1'b0}};
        end
      end
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        for (h = 0; h < 2; h = h + 1) begin
          // Allocate a line or a region pair
          if (alloc_valid && (free_index == e[ENTRY_W-1:0])) begin
            out_reg[e][h]  <= alloc_pair || (look_half == h[0]);
            mark_reg[e][h] <= 1'b0;
            wait_reg[e][h] <= 1'b0;
          end else if (fill_valid && (fill_entry == e[ENTRY_W-1:0]) && (fill_half == h[0])) begin
            out_reg[e][h]  <= 1'b0;
            mark_reg[e][h] <= 1'b0;
            wait_reg[e][h] <= 1'b0;
          end else begin
            if (add_valid && (match_index == e[ENTRY_W-1:0]) && (look_half == h[0])) begin
              out_reg[e][h]  <= 1'b1;
              mark_reg[e][h] <= 1'b0;
            end else if ((mark_valid && match_vec[e] && (look_half == h[0])) ||
                         inval_now[ctx_reg[e]]) begin
              mark_reg[e][h] <= mark_reg[e][h] | out_reg[e][h];
            end
          end

          // Link a waiting load to the line
          if (link_valid && (link_entry == e[ENTRY_W-1:0]) && (look_half == h[0])) begin
            wait_reg[e][h] <= 1'b1;
            tail_reg[e][h] <= slot_index;
            if (!link_append) begin
              head_reg[e][h] <= slot_index;
            end
          end
        end

        if (alloc_valid && (free_index == e[ENTRY_W-1:0])) begin
          ctx_reg[e]    <= look_ctx;
          region_reg[e] <= look_region;
        end
      end
    end
  end

  // Waiting load slots
  integer s;
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        next_reg[s] <= {SLOT_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (link_valid && (slot_index == s[SLOT_W-1:0])) begin
          slot_valid_reg[s] <= 1'b1;
        end else if (serve_release_valid && (serve_release_slot == s[SLOT_W-1:0])) begin
          slot_valid_reg[s] <= 1'b0;
        end
        if (link_valid && link_append && (link_tail == s[SLOT_W-1:0])) begin
          next_reg[s] <= slot_index;
        end
      end
    end
  end

  assign serve_next = next_reg[serve_read_slot];

  // Payload of each waiting load, on the shallow macros, because the pin
  // edges of two deep macros left the router with violations it could not close
  ceu_ram_1r1w #(
      .DEPTH  (SLOTS),
      .WIDTH  (PAY_W),
      .ADDR_W (SLOT_W),
      .SHALLOW(1)
  ) u_payload (
      .clk    (clk),
      .wr_en  (link_valid),
      .wr_addr(slot_index),
      .wr_data(link_payload),
      .rd_en  (serve_read_valid),
      .rd_addr(serve_read_slot),
      .rd_data(serve_payload)
  );

  // Report the contexts that hold entries
  reg [CTXS-1:0] busy;
  integer c;
  always @(*) begin
    busy = {CTXS{1'b0}};
    for (c = 0; c < ENTRIES; c = c + 1) begin
      if (used_vec[c]) begin
        busy[ctx_reg[c]] = 1'b1;
      end
    end
  end

  assign ctx_busy = busy;
  assign entry_valid = used_vec;
  assign slot_valid = slot_valid_reg;

endmodule
