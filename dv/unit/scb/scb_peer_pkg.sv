// =============================================================================
// scb_peer_pkg.sv : packet queues between the link peers and the test
// =============================================================================

package scb_peer_pkg;

  import tsy_pkg::*;

  // Packets for the bridge, by port, and the bridge's stored packets as the
  // peers received them
  tsy_pkt_t to_bridge   [NUM_PORTS][$];
  tsy_pkt_t from_bridge [NUM_PORTS][$];

  // Link-control headers of the bridge, which the peers consume
  tsy_hdr_t link_from_bridge [NUM_PORTS][$];

  // The bridge's OP_LC_UP has arrived on the port, so its class credits are
  // known
  bit       classes_up  [NUM_PORTS];

  // Layout faults seen by the receivers
  string    problems    [$];

endpackage
