// Proof checker binds of jc_biu

bind jc_biu_rid jc_biu_rid_checker u_rid_checker (.*);

bind jc_biu jc_biu_order_checker u_order_checker (.*);
