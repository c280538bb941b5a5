// Tag allocation: free-list head from the table, allocation broadcast from ingress
interface atl_alloc_if #(
    parameter int unsigned NUM_TAGS = atl_pkg::NUM_TAGS,
    parameter int unsigned ID_W = atl_pkg::AXI_ID_W,
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST
);
  localparam int unsigned TAG_W = $clog2(NUM_TAGS);
  localparam int unsigned DEST_W = $clog2(NUM_DEST);

  // Free-list head, valid whenever a tag can be taken this cycle
  logic                         free_valid;
  logic [TAG_W-1:0]             free_tag;
  logic [atl_pkg::GEN_W-1:0]    free_gen;

  // Table occupancy seen by the allocation stage
  logic                         all_quarantined;

  // Allocation, pops the free-list head; tag and gen echo free_tag and free_gen
  logic                         valid;
  logic [TAG_W-1:0]             tag;
  logic [atl_pkg::GEN_W-1:0]    gen;
  logic [ID_W-1:0]              id;
  logic                         write;
  logic [atl_pkg::LEN_W-1:0]    len;
  logic [DEST_W-1:0]            dest;
  logic [atl_pkg::CLASS_W-1:0]  tclass;
  logic [2:0]                   prot;
  logic [63:0]                  addr;

  modport ingress(
      input free_valid, free_tag, free_gen, all_quarantined,
      output valid, tag, gen, id, write, len, dest, tclass, prot, addr
  );

  modport ort(
      output free_valid, free_tag, free_gen, all_quarantined,
      input valid, tag, gen, id, write, len, dest, tclass, prot, addr
  );

  // Timer entry write at allocation
  modport timer(input valid, tag, write, len, dest, tclass);

  modport monitor(
      input free_valid, free_tag, free_gen, all_quarantined,
      input valid, tag, gen, id, write, len, dest, tclass, prot, addr
  );
endinterface
