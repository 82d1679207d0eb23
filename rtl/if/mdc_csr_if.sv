// Register window of one unit behind the APB register block

interface mdc_csr_if;
  // Setup phase: the unit decodes the APB address and returns its word
  logic [15:0] addr;
  logic hit;
  logic hit_static;
  logic [31:0] rdata;

  // Access phase, with the address held from the setup phase
  logic access;
  logic write;
  logic [15:0] access_addr;
  logic [31:0] wdata;
  logic [3:0] strobe;
  // Write data masked by the strobes, for write-one and trigger fields
  logic [31:0] written_ones;
  logic refuse;
  logic commit;

  // Controller enable, for fields that are static while it is set
  logic enabled;

  modport host(
      output addr,
      input hit,
      input hit_static,
      input rdata,
      output access,
      output write,
      output access_addr,
      output wdata,
      output strobe,
      output written_ones,
      input refuse,
      output commit,
      output enabled
  );

  modport unit(
      input addr,
      output hit,
      output hit_static,
      output rdata,
      input access,
      input write,
      input access_addr,
      input wdata,
      input strobe,
      input written_ones,
      output refuse,
      input commit,
      input enabled
  );
endinterface
