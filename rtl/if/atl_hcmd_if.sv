// Software commands to the health manager and status read-back
interface atl_hcmd_if #(
    parameter int unsigned NUM_DEST = atl_pkg::NUM_DEST
);
  localparam int unsigned DEST_W = $clog2(NUM_DEST);

  // One-cycle command; refused is set with done when the command does not apply
  logic                            cmd_valid;
  atl_pkg::health_cmd_e            cmd_kind;
  logic [DEST_W-1:0]               cmd_dest;
  logic                            cmd_done;
  logic                            cmd_refused;

  // Status read, combinational
  logic [DEST_W-1:0]               rd_dest;
  atl_pkg::dest_state_e            rd_state;
  logic [atl_pkg::STRIKE_W-1:0]    rd_strikes;
  logic                            rd_walk_busy;

  logic [atl_pkg::NUM_DRAINS-1:0]  drains_busy;

  modport regs(
      output cmd_valid, cmd_kind, cmd_dest, input cmd_done, cmd_refused,
      output rd_dest, input rd_state, rd_strikes, rd_walk_busy, drains_busy
  );
  modport health(
      input cmd_valid, cmd_kind, cmd_dest, output cmd_done, cmd_refused,
      input rd_dest, output rd_state, rd_strikes, rd_walk_busy, drains_busy
  );
endinterface
