rtl/req_in/mhn_req_in.sv
