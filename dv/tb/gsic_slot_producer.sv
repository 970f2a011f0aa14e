// Slot producer: places the case's samples, channels and descriptors in memory
module gsic_slot_producer (
    input  wire  load_request,
    output logic loaded
);
  import gsic_tb_pkg::*;

  initial begin
    loaded = 1'b0;
    wait (load_request);
    memory.configure(setup);
    memory.load_hex({case_dir, "/memory.hex"});
    note($sformatf("%0d regions declared", setup.regions.size()));
    foreach (setup.regions[r]) begin
      if (setup.regions[r].writable)
        note($sformatf(
             "region %h..%h rw, filled with %02h",
             setup.regions[r].base,
             setup.regions[r].base + setup.regions[r].size - 1,
             setup.poison
             ));
    end
    loaded = 1'b1;
  end

endmodule
