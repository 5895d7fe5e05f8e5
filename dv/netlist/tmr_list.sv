// Lists every triplicated register of the elaborated RTL with its width
module mlg_tmr_list #(
    parameter WIDTH = 1
) ();

  initial begin
    $display("TMR_REG %m %0d", WIDTH);
  end

endmodule

bind mlg_tmr_reg mlg_tmr_list #(.WIDTH(WIDTH)) u_tmr_list ();
