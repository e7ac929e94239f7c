module aly_ram_backdoor;

  import "DPI-C" function void aly_ram_backdoor_register(input string path);

  // the harness finds the macro's own scope from this path and calls its peek and poke exports there
  initial aly_ram_backdoor_register($sformatf("%m"));

endmodule

bind fakeram7_2048x39 aly_ram_backdoor u_backdoor ();
