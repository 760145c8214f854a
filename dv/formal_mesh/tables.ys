# Drive the routing tables from the harness images

# Remove the table registers
select -set tables c:*u_route.table_q* c:*u_route.copy_q* %u t:*dff* %i
delete @tables

# Connect each router to its images
# The driver search and signal map are skipped, because each walks the whole design.
connect -nomap -nounset -set \u_mesh.gen_node[0].gen_live.u_router.u_route.table_q \gen_preset[0].gen_live.table_image
connect -nomap -nounset -set \u_mesh.gen_node[0].gen_live.u_router.u_route.copy_q \gen_preset[0].gen_live.copy_image
connect -nomap -nounset -set \u_mesh.gen_node[1].gen_live.u_router.u_route.table_q \gen_preset[1].gen_live.table_image
connect -nomap -nounset -set \u_mesh.gen_node[1].gen_live.u_router.u_route.copy_q \gen_preset[1].gen_live.copy_image
connect -nomap -nounset -set \u_mesh.gen_node[2].gen_live.u_router.u_route.table_q \gen_preset[2].gen_live.table_image
connect -nomap -nounset -set \u_mesh.gen_node[2].gen_live.u_router.u_route.copy_q \gen_preset[2].gen_live.copy_image
connect -nomap -nounset -set \u_mesh.gen_node[3].gen_live.u_router.u_route.table_q \gen_preset[3].gen_live.table_image
connect -nomap -nounset -set \u_mesh.gen_node[3].gen_live.u_router.u_route.copy_q \gen_preset[3].gen_live.copy_image
connect -nomap -nounset -set \u_mesh.gen_node[5].gen_live.u_router.u_route.table_q \gen_preset[5].gen_live.table_image
connect -nomap -nounset -set \u_mesh.gen_node[5].gen_live.u_router.u_route.copy_q \gen_preset[5].gen_live.copy_image
connect -nomap -nounset -set \u_mesh.gen_node[6].gen_live.u_router.u_route.table_q \gen_preset[6].gen_live.table_image
connect -nomap -nounset -set \u_mesh.gen_node[6].gen_live.u_router.u_route.copy_q \gen_preset[6].gen_live.copy_image
connect -nomap -nounset -set \u_mesh.gen_node[7].gen_live.u_router.u_route.table_q \gen_preset[7].gen_live.table_image
connect -nomap -nounset -set \u_mesh.gen_node[7].gen_live.u_router.u_route.copy_q \gen_preset[7].gen_live.copy_image
connect -nomap -nounset -set \u_mesh.gen_node[8].gen_live.u_router.u_route.table_q \gen_preset[8].gen_live.table_image
connect -nomap -nounset -set \u_mesh.gen_node[8].gen_live.u_router.u_route.copy_q \gen_preset[8].gen_live.copy_image
