module cro_pkg_check;
  import cro_pkg::*;

  // record layout must fill exactly one dram word
  if (RECORD_USED_W > RECORD_W) begin : g_record_overflow
    $error("flow record fields exceed %0d bits", RECORD_W);
  end

  if ($bits(flow_record_t) != RECORD_W) begin : g_record_width
    $error("flow record is %0d bits", $bits(flow_record_t));
  end

  if (DESC_W > 400) begin : g_desc_width
    $error("descriptor grew to %0d bits", DESC_W);
  end
endmodule
