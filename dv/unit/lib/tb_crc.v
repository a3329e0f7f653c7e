// Checks the CRC functions against vectors from an independent model.
module tb_crc;

  `include "ysl_crc.vh"

  localparam COUNT = 2000;

  reg     [    95:0] vectors          [0:COUNT-1];
  reg     [    15:0] crc16_in;
  reg     [    31:0] word;
  reg     [    15:0] crc16_out;
  reg     [     7:0] crc8_in;
  reg     [     7:0] data;
  reg     [     7:0] crc8_out;
  reg     [     7:0] scw_out;
  reg     [    15:0] check16;
  reg     [     7:0] check8;
  integer            index;
  integer            word_errors = 0;
  integer            byte_errors = 0;
  integer            scw_errors = 0;
  integer            check_errors = 0;
  integer            passed = 0;
  integer            failed = 0;
  reg     [8*256-1:0] vector_file;  // room for a deep build folder

  task report;
    input [8*24-1:0] name;
    input integer errors;
    begin
      if (errors == 0) begin
        $display("PASS %0s", name);
        passed = passed + 1;
      end else begin
        $display("FAIL %0s (%0d mismatches)", name, errors);
        failed = failed + 1;
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", vector_file)) vector_file = "crc_vectors.hex";
    $readmemh(vector_file, vectors);

    // check values of "123456789"
    check16 = `YSL_CRC16_INIT;
    check8  = `YSL_CRC8_INIT;
    for (index = 0; index < 9; index = index + 1) begin
      check16 = ysl_crc16_byte(check16, 8'h31 + index[7:0]);
      check8  = ysl_crc8_byte(check8, 8'h31 + index[7:0]);
    end
    if (check16 != 16'h29B1) check_errors = check_errors + 1;
    if (check8 != 8'hFB) check_errors = check_errors + 1;
    if (ysl_crc16_word(
            ysl_crc16_word(`YSL_CRC16_INIT, 32'h3433_3231), 32'h3837_3635
        ) != ysl_crc16_byte(
            ysl_crc16_byte(
                ysl_crc16_byte(
                    ysl_crc16_byte(
                        ysl_crc16_byte(
                            ysl_crc16_byte(
                                ysl_crc16_byte(ysl_crc16_byte(`YSL_CRC16_INIT, 8'h31), 8'h32), 8'h33
                            ),
                            8'h34
                        ),
                        8'h35
                    ),
                    8'h36
                ),
                8'h37
            ),
            8'h38
        )) begin
      check_errors = check_errors + 1;
    end

    for (index = 0; index < COUNT; index = index + 1) begin
      {crc16_in, word, crc16_out, crc8_in, data, crc8_out, scw_out} = vectors[index];
      if (ysl_crc16_word(crc16_in, word) !== crc16_out) word_errors = word_errors + 1;
      if (ysl_crc8_byte(crc8_in, data) !== crc8_out) byte_errors = byte_errors + 1;
      if (ysl_crc8_scw(word) !== scw_out) scw_errors = scw_errors + 1;
    end

    report("crc_check_values", check_errors);
    report("crc16_word", word_errors);
    report("crc8_byte", byte_errors);
    report("crc8_scw", scw_errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
