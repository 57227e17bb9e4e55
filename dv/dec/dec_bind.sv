module dec_bind;
  bind hf_pdec hf_pdec_checker u_pdec_checker (.*);
  bind hf_uopc hf_uopc_checker u_uopc_checker (.*);
  bind hf_uopc_queue hf_uopc_queue_checker u_queue_checker (.*);
endmodule
