// Interrupt line monitor

module hnl_irq_monitor #(
    parameter int LINES = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [LINES-1:0] i_irq
);

  longint unsigned cycle = 0;
  int errors = 0;
  int log_fd = 0;
  int rises[LINES];
  int falls[LINES];
  bit allowed[LINES];
  logic [LINES-1:0] previous;

  initial begin
    for (int q = 0; q < LINES; q++) begin
      rises[q] = 0;
      falls[q] = 0;
      allowed[q] = 1'b1;
    end
    previous = '0;
  end

  function automatic void set_log(int fd);
    log_fd = fd;
  endfunction

  // A line that is not allowed must not rise
  function automatic void allow(int line, bit enable);
    allowed[line] = enable;
    if (!enable && previous[line]) begin
      $error("irq: line %0d is high where no interrupt is expected", line);
      errors++;
    end
  endfunction

  function automatic void clear_counts();
    for (int q = 0; q < LINES; q++) begin
      rises[q] = 0;
      falls[q] = 0;
    end
  endfunction

  function automatic logic level(int line);
    return previous[line];
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      previous <= '0;
    end else begin
      if ($isunknown(i_irq)) begin
        $error("irq: unknown interrupt level %b", i_irq);
        errors++;
      end
      for (int q = 0; q < LINES; q++) begin
        if (i_irq[q] && !previous[q]) begin
          rises[q]++;
          if (log_fd != 0) $fdisplay(log_fd, "IRQ %0d %0d 1", cycle, q);
          if (!allowed[q]) begin
            $error("irq: line %0d rose at cycle %0d where no interrupt is expected", q, cycle);
            errors++;
          end
        end
        if (!i_irq[q] && previous[q]) begin
          falls[q]++;
          if (log_fd != 0) $fdisplay(log_fd, "IRQ %0d %0d 0", cycle, q);
        end
      end
      previous <= i_irq;
    end
  end

endmodule
