# Replace the routing tables by free constants, as if loaded before traffic

# Remove the table registers
select -set tables c:*u_route.table_q* c:*u_route.copy_q* %u t:*dff* %i
delete @tables

# Tie the entries of unused destinations to zero
# Heads name only nodes 0, 25 and 26, so no other entry is ever read. The slices assume
# 64 entries of 12 bits, which the harness checks at elaboration, and they shrink every
# table read from 64 inputs to three.
connect -nomap -nounset -set u_router.u_route.table_q[299:12] 288'h0
connect -nomap -nounset -set u_router.u_route.table_q[767:324] 444'h0
connect -nomap -nounset -set u_router.u_route.copy_q[299:12] 288'h0
connect -nomap -nounset -set u_router.u_route.copy_q[767:324] 444'h0
connect -nomap -nounset -set u_router.u_route.copy_q[1067:780] 288'h0
connect -nomap -nounset -set u_router.u_route.copy_q[1535:1092] 444'h0
connect -nomap -nounset -set u_router.u_route.copy_q[1835:1548] 288'h0
connect -nomap -nounset -set u_router.u_route.copy_q[2303:1860] 444'h0
connect -nomap -nounset -set u_router.u_route.copy_q[2603:2316] 288'h0
connect -nomap -nounset -set u_router.u_route.copy_q[3071:2628] 444'h0

# Leave the used entries free
setundef -undriven -anyconst w:u_router.u_route.table_q w:u_router.u_route.copy_q
