// Port widths of hnd_top for the Icarus gate-level benches
//
// Icarus cannot read hnd_pkg (it has no unpacked array parameters), so the netlist
// benches take the widths of the interface specification from here. The build fails
// on any port whose width differs from the netlist's.
package tb_gate_pkg;

  localparam int unsigned StreamW = 96;
  localparam int unsigned CceW = 8;

  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;

  localparam int unsigned AxiAddrW = 40;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;

endpackage
