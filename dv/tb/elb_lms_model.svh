// Loop model of the estimator
