// Drives the model from an event script and counts clean and planted-fault cases
module ppy_model_selftest;
  import ppy_model_pkg::*;

  initial begin
    ppy_model model;
    string path;
    string line;
    int fd;
    int passed;
    int failed;
    int unsigned errors_before;

    passed = 0;
    failed = 0;
    errors_before = 0;
    if (!$value$plusargs("events=%s", path)) begin
      $display("%%Error: no +events= script given");
      $display("0 passed, 1 failed");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("%%Error: cannot open %s", path);
      $display("0 passed, 1 failed");
      $finish;
    end

    model = new(8, 64);
    model.set_verbose($test$plusargs("verbose"));
    while ($fgets(
        line, fd
    ) > 0) begin
      case (line.substr(
          0, 0
      ))
        "X": model.core_reset();

        "W": begin
          int unsigned addr;
          int unsigned data;
          void'($sscanf(line, "W %h %h", addr, data));
          model.write_register(addr, data);
        end

        "P": begin
          int unsigned id;
          int unsigned opcode;
          int unsigned args[6];
          void'($sscanf(
              line,
              "P %d %h %h %h %h %h %h %h",
              id,
              opcode,
              args[0],
              args[1],
              args[2],
              args[3],
              args[4],
              args[5]
          ));
          model.push_command(id, opcode, args);
        end

        "S": begin
          longint unsigned t0;
          string codes;
          int gap_at;
          void'($sscanf(line, "S %d %s %d", t0, codes, gap_at));
          for (int n = 0; n < codes.len() / 2; n++) begin
            bit [7:0] code;
            code = 8'(codes.substr(2 * n, 2 * n + 1).atohex());
            model.push_sample(t0 + longint'(n), code[7:4], code[3:0], n == gap_at);
          end
        end

        "R": begin
          bit [511:0] rec;
          void'($sscanf(line, "R %h", rec));
          model.check_record(rec);
        end

        "F": model.final_check();

        // worked example of the Loop arithmetic section
        "E": begin
          longint unsigned mu, mx, mux, m3, mg2, mg3, mc;
          int eu, ex, eux, e3, eg2, eg3, ec, row;
          bit ok;
          model.loops.loop_terms(80, 40920, mu, eu, mx, ex, mux, eux, row);
          ppy_model_loops::multiply(mux, eux, mx, ex, m3, e3);
          model.loops.coefficient(2, row, mc, ec);
          ppy_model_loops::multiply(mc, ec, m3, e3, mg3, eg3);
          model.loops.coefficient(1, row, mc, ec);
          ppy_model_loops::multiply(mc, ec, mux, eux, mg2, eg2);
          ok = model.loops.defined() && mu == 33587 && eu == -37 && mx == 41942 && ex == -22 &&
              row == 5 && ppy_model_loops::apply(1043, mg3, eg3) == 14062247 &&
              ppy_model_loops::apply(1043, mg2, eg2) == 1235012128;
          if (ok) passed++;
          else failed++;
          $display("%s spec_loop_example: u (%0d, %0d) x (%0d, %0d) row %0d", ok ? "PASS" : "FAIL",
                   mu, eu, mx, ex, row);
        end

        "T": begin
          string name;
          string kind;
          int unsigned new_errors;
          bit ok;
          void'($sscanf(line, "T %s %s", name, kind));
          new_errors = model.error_count() - errors_before;
          errors_before = model.error_count();
          ok = (kind == "clean") ? new_errors == 0 : new_errors != 0;
          if (ok) passed++;
          else failed++;
          $display("%s %s: %0d model errors (%s expected)", ok ? "PASS" : "FAIL", name, new_errors,
                   kind == "clean" ? "none" : "some");
          if (kind == "clean") model.report();
        end

        default: ;
      endcase
    end
    $fclose(fd);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "model self-test failed");
    $finish;
  end
endmodule
