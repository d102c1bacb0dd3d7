// File handles shared by the testbench and the monitors it binds into the design
`timescale 1ps / 1ps
package tbt_tb_probe_pkg;

  int risk_host_file;
  int risk_parity_file;
  int book_host_file;

endpackage
