// a + b modulo 2^K - 1, zero kept as all zeros, included inside a module that has K
function [K-1:0] mod_add;
  input [K-1:0] a;
  input [K-1:0] b;
  reg [K:0] sum;
  reg [K-1:0] folded;
  begin
    sum = {1'b0, a} + {1'b0, b};
    folded = sum[K-1:0] + {{(K - 1) {1'b0}}, sum[K]};
    mod_add = (folded == {K{1'b1}}) ? {K{1'b0}} : folded;
  end
endfunction
