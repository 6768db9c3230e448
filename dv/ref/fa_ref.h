/* Fritillary-AER transaction-level reference model, DPI-C entry points */
#ifndef FA_REF_H
#define FA_REF_H

#ifdef __cplusplus
extern "C" {
#endif

/* Ports and error classes */
enum {
    FA_REF_EAST = 0,
    FA_REF_WEST = 1,
    FA_REF_NORTH = 2,
    FA_REF_SOUTH = 3,
    FA_REF_LOCAL = 4
};

enum {
    FA_REF_TURN = 0,
    FA_REF_DISABLED_BRANCH = 1,
    FA_REF_NO_BRANCH = 2,
    FA_REF_BAD_VC = 3,
    FA_REF_BAD_TYPE = 4,
    FA_REF_DEAD_CHANNEL = 5,
    FA_REF_UNDELIVERABLE = 6,
    FA_REF_CLASSES = 13
};

/* Configuration */
void fa_ref_reset(int width, int height);
void fa_ref_set_port_enable(int x, int y, int mask);
void fa_ref_set_entry(int x, int y, int tree, int mask);

/* Spike routing and deliveries */
int fa_ref_hop(int x, int y, int in_port, int in_vc, int tree, int *vc1_mask);
void fa_ref_inject(int x, int y, int step, long long flit);
int fa_ref_deliver(int x, int y, int step, long long flit);
int fa_ref_release(int x, int y, int step);
int fa_ref_started(void);
int fa_ref_pending(int x, int y, int step);

/* Copies caught by a port change or a router reset. A copy of a stamped
 * spike sits at (x,y), arrived on in_port and in_vc, with the branches it has
 * not yet sent (bit 4 local), or -1 when it has not been routed there yet.
 * Withdraw takes back what the rest of its route adds under the current port
 * enables, resume adds it. Both return the number of deliveries. */
int fa_ref_withdraw(int x, int y, int in_port, int in_vc, int branches, int step, long long flit);
int fa_ref_resume(int x, int y, int in_port, int in_vc, int branches, int step, long long flit);
void fa_ref_set_down(int x, int y, int down);

/* Error counts */
long long fa_ref_errors(int x, int y, int cls);
void fa_ref_add_errors(int x, int y, int cls, int count);

/* Management and flush */
int fa_ref_mgmt_next(int x, int y, int dest_x, int dest_y);
int fa_ref_longest_token_path(void);

#ifdef __cplusplus
}
#endif

#endif
