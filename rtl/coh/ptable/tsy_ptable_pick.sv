// =============================================================================
// tsy_ptable_pick.sv : fixed-priority pick of one entry
// =============================================================================

module tsy_ptable_pick
  import tsy_pkg::*;
  import tsy_ptable_pkg::*;
(
    input  tsy_ptable_vec_t                hit_i,
    output logic                           found_o,
    output logic            [SOCKET_W-1:0] socket_o,
    output logic            [ PSLOT_W-1:0] slot_o,
    output tsy_ptable_vec_t                onehot_o
);

  logic [NUM_SOCKETS-1:0] socket_any;
  logic [NUM_SOCKETS-1:0] socket_first;
  logic [ PT_ENTRIES-1:0] slot_any;
  logic [ PT_ENTRIES-1:0] slot_first;

  // Lowest socket with a hit
  always_comb begin
    for (int unsigned socket = 0; socket < NUM_SOCKETS; socket++) begin
      socket_any[socket] = |hit_i[socket];
    end
    socket_first = socket_any & ~(socket_any - 1'b1);
  end

  // Lowest slot of that socket
  always_comb begin
    slot_any = '0;
    for (int unsigned socket = 0; socket < NUM_SOCKETS; socket++) begin
      if (socket_first[socket]) begin
        slot_any |= hit_i[socket];
      end
    end
    slot_first = slot_any & ~(slot_any - 1'b1);
  end

  // Encode
  always_comb begin
    socket_o = '0;
    slot_o   = '0;
    for (int unsigned socket = 0; socket < NUM_SOCKETS; socket++) begin
      if (socket_first[socket]) begin
        socket_o |= SOCKET_W'(socket);
      end
    end
    for (int unsigned slot = 0; slot < PT_ENTRIES; slot++) begin
      if (slot_first[slot]) begin
        slot_o |= PSLOT_W'(slot);
      end
    end
    for (int unsigned socket = 0; socket < NUM_SOCKETS; socket++) begin
      onehot_o[socket] = socket_first[socket] ? slot_first : '0;
    end
  end

  assign found_o = |socket_any;

endmodule
