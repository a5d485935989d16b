// Front-end stream definitions
//
// Included inside ak_prs, ak_clu, ak_mon_mask and their checkers after ak_pdc_defs.vh.

// Parser items: {type, group, payload}
// A pixel hit or group uses the cluster record fields AK_CLU_CN_LSB to
// AK_CLU_PH_LSB, with a single hit's pulse height in slot 0. A token uses the
// AK_TOK_* fields with the link left zero.
localparam integer AK_PITEM_W = 50;
localparam integer AK_PITEM_TYPE_LSB = 48;
localparam integer AK_PITEM_GROUP_BIT = 47;
localparam integer AK_PITEM_HIT_W = 47;

// A frame end with this bit set ends a frame whose marker adopt mode rejected. The
// clusterizer closes its open cluster on it and sends nothing for it.
localparam integer AK_PITEM_QUIET_BIT = 46;

// Mask lookup port. A request is a one-cycle pulse sent against a credit, and the
// mask queues it per link. ak_mask_gnt returns the credit from a register in the
// cycle after the bank takes the read, and the answer follows it after
// AK_MASK_ANSWER_DELAY cycles.
localparam integer AK_MASK_PORT_ADDR_W = 13;
localparam integer AK_MASK_WORD_W = 64;
localparam integer AK_MASK_CREDITS = 4;
localparam integer AK_MASK_ANSWER_DELAY = 1;

// Clusterizer lookup queues: items taken, requests not sent and answers not
// used, each deep enough for a round trip with three cycles of grant wait
localparam integer AK_CLU_QUEUE_DEPTH = 8;
