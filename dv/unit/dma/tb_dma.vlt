`verilator_config

// Agents keep their own bookkeeping in blocking variables at the clock edge and drive the DUT with nonblocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/dma/tb_dma*.sv"

// Helper classes live inside the testbench modules that use them
lint_off -rule DECLFILENAME -file "*dv/unit/dma/tb_dma*.sv"

// The linter reports class members as unused even where they are read through handles
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/dma/tb_dma*.sv"

// The shared memory model keeps throughput and progress bookkeeping that only the top-level testbench reads
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/bth_axi_mem.sv"

// Its helper names match names in this testbench
lint_off -rule VARHIDDEN -file "*dv/tb/bth_axi_mem.sv"
