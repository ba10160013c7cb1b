// Register header check

module tb_regs;

  import "DPI-C" function int gr_regs_count();
  import "DPI-C" function string gr_regs_name(input int index);
  import "DPI-C" function longint gr_regs_value(input int index);

  typedef struct {
    string name;
    longint value;
  } pkg_const_t;

  `include "regs_list.svh"

  initial begin
    longint header[string];
    int errors;
    int compared;

    errors = 0;
    compared = 0;

    // Collect the header constants
    for (int index = 0; index < gr_regs_count(); index++) begin
      header[gr_regs_name(index)] = gr_regs_value(index);
    end
    $display("tb_regs: %0d header constants, %0d package constants", header.num(), PKG_COUNT);

    // Compare every package constant with the header
    foreach (pkg_consts[index]) begin
      string name;
      name = pkg_consts[index].name;
      if (!header.exists(name)) begin
        $error("%s is in gr_pkg but not in gr_regs.h", name);
        errors++;
      end else if (header[name] != pkg_consts[index].value) begin
        $error("%s is 0x%0h in gr_pkg but 0x%0h in gr_regs.h", name, pkg_consts[index].value,
               header[name]);
        errors++;
      end else begin
        compared++;
      end
    end

    // Look for register addresses that only the header has
    foreach (header[name]) begin
      bit found;
      found = 0;
      foreach (pkg_consts[index]) begin
        if (pkg_consts[index].name == name) found = 1;
      end
      if (!found && name.substr(0, 6) == "GR_REG_") begin
        $error("%s is in gr_regs.h but not in gr_pkg", name);
        errors++;
      end
    end

    if (compared == 0) begin
      $error("no register was compared");
      errors++;
    end

    $display("tb_regs: %0d constants agree, %0d errors", compared, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
