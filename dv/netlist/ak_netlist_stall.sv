// Stall monitor stand-in for the netlist
module ak_e2e_stall;
  function void report();
    $display("[stall] no stall monitor in the netlist build");
  endfunction
endmodule

// Bind by port-free instance, since the netlist has none of the monitored nets
bind ak_pdc ak_e2e_stall u_stall ();
