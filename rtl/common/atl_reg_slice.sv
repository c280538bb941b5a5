// Register slice of a valid/ready channel.
// The port register drives out_valid and out_data from flops. With SKID the
// slice adds one skid entry and takes in_ready from a flop, so neither side's
// ready reaches the other; without it the port register reloads in the cycle
// its beat leaves. With GATE_VALID, out_valid is held low while port_en is low
// and the beats stay in the slice.
module atl_reg_slice #(
    parameter int unsigned WIDTH      = 1,
    parameter bit          SKID       = 1'b1,
    parameter bit          GATE_VALID = 1'b1,
    // Skid slices only: in_ready is low in the cycle after port_en was low
    parameter bit          GATE_READY = 1'b0,
    // Load the data registers whenever they are free, beat or not, so their
    // enables do not wait for in_valid
    parameter bit          EAGER_LOAD = 1'b0,
    // Data registers behind one clock gate, opened by their load enables
    parameter bit          GATE_CLOCK = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    // Unused when neither valid nor ready is gated
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             port_en,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int unsigned NUM_ENTRIES = SKID ? 2 : 1;
  localparam int unsigned PORT_ENTRY = 0;
  localparam int unsigned SKID_ENTRY = 1;

  logic                              take;
  logic                              leave;
  logic                              full_q;
  logic                              full_next;
  logic                              skid_valid;
  logic                              port_load;
  logic [      WIDTH-1:0]            port_next;
  logic [      WIDTH-1:0]            port_q;
  logic [NUM_ENTRIES-1:0]            data_load;
  logic [NUM_ENTRIES-1:0][WIDTH-1:0] data_next;
  logic [NUM_ENTRIES-1:0][WIDTH-1:0] data_q;

  assign take = in_valid & in_ready;
  assign leave = out_valid & out_ready;

  // Occupancy
  assign full_next = take | skid_valid | (full_q & !leave);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q <= 1'b0;
    end else begin
      full_q <= full_next;
    end
  end

  if (GATE_VALID) begin : g_valid_gated
    logic valid_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= port_en & full_next;
      end
    end

    assign out_valid = valid_q;
  end else begin : g_valid_plain
    assign out_valid = full_q;
  end

  // Skid entry
  if (SKID) begin : g_skid
    logic skid_valid_q;
    logic skid_next;

    assign skid_next = full_q & !leave & (skid_valid_q | take);
    assign skid_valid = skid_valid_q;
    assign port_next = skid_valid_q ? data_q[SKID_ENTRY] : in_data;

    assign data_load[SKID_ENTRY] = EAGER_LOAD ? !skid_valid_q : (take & full_q & !leave);
    assign data_next[SKID_ENTRY] = in_data;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        skid_valid_q <= 1'b0;
      end else begin
        skid_valid_q <= skid_next;
      end
    end

    if (GATE_READY) begin : g_ready_gated
      logic ready_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          ready_q <= 1'b0;
        end else begin
          ready_q <= port_en & !skid_next;
        end
      end

      assign in_ready = ready_q;
    end else begin : g_ready_plain
      assign in_ready = !skid_valid_q;
    end
  end else begin : g_no_skid
    assign skid_valid = 1'b0;
    assign in_ready   = !full_q | leave;
    assign port_next  = in_data;
  end

  // Port register. It takes the skid entry when that holds a beat, else in_data.
  if (EAGER_LOAD) begin : g_load_eager
    assign port_load = !full_q | leave;
  end else begin : g_load_taken
    assign port_load = (skid_valid & leave) | (take & (!full_q | leave));
  end

  assign data_load[PORT_ENTRY] = port_load;
  assign data_next[PORT_ENTRY] = port_next;

  // Data registers
  //
  // With SKID the port register and the skid entry share the clock gate, which
  // opens when either of them loads. Each keeps its own load enable.
  if (GATE_CLOCK) begin : g_port_gated
    logic port_clk;

    atl_clock_gate u_port_cg (
        .clk      (clk),
        .en       (|data_load),
        .test_en  (1'b0),
        .clk_gated(port_clk)
    );

    always_ff @(posedge port_clk) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (data_load[e]) begin
          data_q[e] <= data_next[e];
        end
      end
    end
  end else begin : g_port_plain
    always_ff @(posedge clk) begin
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (data_load[e]) begin
          data_q[e] <= data_next[e];
        end
      end
    end
  end

  assign port_q   = data_q[PORT_ENTRY];
  assign out_data = port_q;

endmodule
