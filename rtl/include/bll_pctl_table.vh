// Throughput table row of (tenant, capacity): 17 rows per tenant, capacity 0 to 16
function automatic [7:0] table_addr;
  input [2:0] tenant;
  input [4:0] capacity;
  begin
    table_addr = {1'b0, tenant, 4'd0} + {5'd0, tenant} + {3'd0, capacity};
  end
endfunction
