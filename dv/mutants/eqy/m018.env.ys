m017.env.ys