// ============================================================================
// gk_port_log.sv : clock edges of selected port events
// ============================================================================
// Filled by the testbench top from the values sampled at each rising edge,
// so an event and a register write seen at one edge share a cycle.
class gk_port_log;

  static bit        enabled;
  static longint    edge_count;
  static longint    apb_write_edge [bit [15:0]];
  static longint    far_r_edges    [$];
  static longint    far_w_edges    [$];
  static longint    irq_rise_edges [$];

  static function void clear();
    apb_write_edge.delete();
    far_r_edges.delete();
    far_w_edges.delete();
    irq_rise_edges.delete();
  endfunction

  // Beats of a list seen before edge
  static function int count_before(longint edges[$], longint edge_limit);
    int count = 0;
    foreach (edges[index]) if (edges[index] < edge_limit) count++;
    return count;
  endfunction

endclass
