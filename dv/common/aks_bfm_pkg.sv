// ============================================================================
// aks_bfm_pkg.sv
// Shared types of the bus-functional models
// ============================================================================

package aks_bfm_pkg;

  // Beats on demand for a stream source whose own queue is empty. A
  // testbench that keeps its stimulus elsewhere extends this class, so that
  // each beat leaves its queue only in the cycle that it goes on the bus.
  virtual class aks_bfm_feed #(
      parameter int unsigned DATA_W = 64,
      parameter int unsigned USER_W = 1
  );
    virtual function bit next(output logic [DATA_W-1:0] data, output logic [USER_W-1:0] user);
      data = '0;
      user = '0;
      return 0;
    endfunction
  endclass

endpackage
