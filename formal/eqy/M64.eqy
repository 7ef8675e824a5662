# one partition per group of like-named signals instead of one per bit
[partition olm_kbest_level]
merge /path.*/
merge /surv_.*/
merge /u_select\..*/
merge /acc.*/
merge /coupled.*/
merge /metric.*/
merge /term_.*/
merge /dist_.*/
merge /energy_.*/
merge /coord_.*/
merge /inside_.*/
merge /.*valid.*/
