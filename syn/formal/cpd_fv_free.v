module cpd_fv_free (
    output value
);

  assign value = $anyseq;

endmodule
